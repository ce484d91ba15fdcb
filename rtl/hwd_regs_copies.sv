// ============================================================================
// hwd_regs_copies.sv  Two parity-checked copies of one register field
// ============================================================================

module hwd_regs_copies #(
    parameter int               WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET = '0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [WIDTH-1:0]            i_write_mask,
    input  logic [WIDTH-1:0]            i_write_data,
    input  logic [      1:0][WIDTH-1:0] i_flip,
    input  logic [      1:0][WIDTH-1:0] i_flip_nxt,
    output logic [      1:0][WIDTH-1:0] o_copy,
    output logic [WIDTH-1:0]            o_value,
    output logic                        o_repair,
    output logic                        o_corrected,
    output logic                        o_error
);

  localparam int COPIES = 2;

  // --------------------------------------------------------------------------
  // Check
  // --------------------------------------------------------------------------
  // Copy 1 is stored inverted. Each copy keeps the even parity of its stored
  // bits, taken before the sweep flip that i_flip names. Synthesis would
  // otherwise merge the copies, because they agree from reset on.
  (* keep *)
  logic [COPIES-1:0][WIDTH-1:0] copy_r;
  (* keep *)
  logic [COPIES-1:0]            parity_r;
  logic [COPIES-1:0][WIDTH-1:0] stored;
  logic [COPIES-1:0]            bad;
  logic                         differ;
  logic                         disturbed;
  logic                         correctable;
  logic [COPIES-1:0]            reload;

  // The parity of the flip mask is folded in at the end of each tree, to keep
  // the wide fan-out of the kept masks off the repair path into the fault
  // unit.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_check
    assign stored[copy] = copy_r[copy] ^ i_flip[copy];
    assign bad[copy]    = ^{copy_r[copy], parity_r[copy]} ^ (^i_flip[copy]);
  end

  assign differ      = stored[0] != ~stored[1];
  assign disturbed   = differ | (|bad);
  assign correctable = bad[0] ^ bad[1];
  assign reload      = correctable ? bad : '0;

  // --------------------------------------------------------------------------
  // Loads
  // --------------------------------------------------------------------------
  // A copy loads only at reset, from a write of the field and from the other
  // copy when its own parity alone fails. A write of part of an array field
  // keeps the rest of each copy from that copy.
  logic                         write;
  logic [COPIES-1:0][WIDTH-1:0] loaded;
  logic [COPIES-1:0][WIDTH-1:0] copy_nxt;
  logic [COPIES-1:0]            parity_nxt;

  assign write = |i_write_mask;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_load
    localparam logic [WIDTH-1:0] POLARITY = (copy == 0) ? '0 : '1;

    logic [WIDTH-1:0] source;

    assign source           = reload[copy] ? ~stored[COPIES-1-copy] : stored[copy];
    assign loaded[copy]     = (source & ~i_write_mask) | ((i_write_data ^ POLARITY) & i_write_mask);
    assign copy_nxt[copy]   = loaded[copy] ^ i_flip_nxt[copy];
    assign parity_nxt[copy] = (write || reload[copy]) ? ^loaded[copy] : parity_r[copy];
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic retry_r;
  logic stuck_r;
  logic stuck_nxt;
  logic repeated;

  // A reload that did not take points to a stuck copy, so the difference is
  // reported as an error instead of a correction and the reload goes on.
  assign repeated  = correctable & retry_r;
  assign stuck_nxt = disturbed & (stuck_r | repeated);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r[0] <= RESET;
      copy_r[1] <= ~RESET;
      parity_r  <= {^(~RESET), ^RESET};
      retry_r   <= 1'b0;
      stuck_r   <= 1'b0;
    end else begin
      copy_r   <= copy_nxt;
      parity_r <= parity_nxt;
      retry_r  <= |reload;
      stuck_r  <= stuck_nxt;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // The copy lines come straight from the registers, an upset included. The
  // first reload of a repair is flagged, so that the fault unit can hold off
  // its check of those lines for that cycle. A reload that repeats is not
  // flagged, because a stuck copy must reach the check.
  assign o_copy      = copy_r;
  assign o_repair    = correctable & ~retry_r;

  // The value in use takes the other copy in the cycle before a reload of
  // copy 0, so an upset of copy 0 never reaches the configuration outputs.
  assign o_value     = reload[0] ? ~stored[1] : stored[0];
  assign o_corrected = retry_r & ~disturbed & ~stuck_r;
  assign o_error     = disturbed & (~correctable | retry_r);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_reload_from_good_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      reload
  ) && (reload & ~bad) == '0);

  a_reload_only_when_disturbed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reload != '0 |-> disturbed);

  a_unresolved_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) disturbed && !correctable |-> o_error);

  a_repair_flagged_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_repair |=> !o_repair);

  a_report_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_corrected |=> !o_corrected);
`endif

endmodule

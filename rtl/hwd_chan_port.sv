// ============================================================================
// hwd_chan_port.sv  Core 0 readies, credits and presented beats
// ============================================================================

module hwd_chan_port
  import hwd_pkg::*;
#(
    parameter int COPIES = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_core_rst_n,
    input logic i_lock,
    input logic [SKEW_W-1:0] i_skew,

    // Core 0 requests, and each core's own pages with three cores
    input logic                                 i_aw_valid,
    input logic     [AXI_ADDR_W-1:REGION_GRAIN] i_aw_page   [COPIES],
    input logic                                 i_w_valid,
    input logic                                 i_w_last,
    input logic                                 i_b_ready,
    input logic                                 i_ar_valid,
    input logic     [AXI_ADDR_W-1:REGION_GRAIN] i_ar_page   [COPIES],
    input logic                                 i_r_ready,
    input tcm_req_t                             i_tcm,
    input logic                                 i_save_valid,
    input logic                                 i_rest_ready,

    // Lock-mode responses, one copy per core with three cores
    output axi_rsp_t o_rsp  [COPIES],
    output logic     o_aw_ni,
    output logic     o_ar_ni,

    // Quiesce and halt
    input  logic i_quiesce,
    input  logic i_halt_req,
    output logic o_quiet,
    input  logic i_cop_handshake,
    input  logic i_cop_shown,

    // Credits
    input logic i_aw_credit,
    input logic i_w_credit,
    input logic i_ar_credit,
    input logic i_aw_drop,
    input logic i_w_drop,
    input logic i_ar_drop,
    input logic i_aw_hold,

    // B and R from the commit buffer
    input  logic   i_b_valid,
    input  axi_b_t i_b,
    output logic   o_b_ready,
    input  logic   i_r_valid,
    input  axi_r_t i_r,
    output logic   o_r_ready,

    // Non-idempotent regions
    input  logic [AXI_ADDR_W-1:REGION_GRAIN] i_region_base [NUM_REGIONS],
    input  logic [AXI_ADDR_W-1:REGION_GRAIN] i_region_limit[NUM_REGIONS],
    input  logic [          NUM_REGIONS-1:0] i_region_en,
    output logic                             o_ni_pending,
    input  logic                             i_ni_allow,

    // TCM
    input  logic     i_fence_open,
    output tcm_req_t o_tcm_req,
    input  logic     i_tcm_ready,
    output logic     o_tcm_ready [COPIES],

    // Save and restore
    input  logic    i_save_enable,
    output logic    o_save_ready [COPIES],
    input  rest_code_t i_rest,
    output logic    o_rest_ready,
    output rest_code_t o_rest [COPIES]
);

  localparam int BURST_CNT_W = 4;
  localparam logic [BURST_CNT_W-1:0] BURST_CNT_MAX = '1;
  localparam int QUIET_W = 3;
  localparam logic [QUIET_W-1:0] QUIET_MAX = '1;
  localparam logic [QUIET_W-1:0] QUIET_LAT = QUIET_W'(CMP_LAT);
  localparam int B_W = $bits(axi_b_t);
  localparam int R_W = $bits(axi_r_t);
  localparam int REST_W = $bits(rest_code_t) - 1;

  // ==========================================================================
  // Port enables
  // ==========================================================================
  // No ready is given while the block or core 0 is in reset. Readies that
  // feed the commit buffer are given in lock mode only.
  logic allow;
  logic lock_allow;

  assign allow      = i_rst_n & i_core_rst_n & !i_quiesce;
  assign lock_allow = allow & i_lock;

  // ==========================================================================
  // Non-idempotent hold
  // ==========================================================================
  logic aw_page_hit;
  logic ar_page_hit;
  logic aw_ni_hit;
  logic ar_ni_hit;
  logic aw_ni_go;
  logic ar_ni_go;
  logic ni_grant_r;
  logic ni_grant_nxt;

  hwd_region u_aw_region (
      .i_page (i_aw_page[0]),
      .i_base (i_region_base),
      .i_limit(i_region_limit),
      .i_en   (i_region_en),
      .o_hit  (aw_page_hit)
  );

  hwd_region u_ar_region (
      .i_page (i_ar_page[0]),
      .i_base (i_region_base),
      .i_limit(i_region_limit),
      .i_en   (i_region_en),
      .o_hit  (ar_page_hit)
  );

  // With three cores each core's own page is decoded, and in lock mode the
  // hit is the majority of the three decodes. The address majority is kept
  // off these paths because hold repair pads the address inputs for the
  // comparator. Two cores with the same page give the hit of that page, and
  // three different pages are a no-majority verdict, which admits nothing.
  if (COPIES == 3) begin : g_region_vote
    logic aw_copy_hit  [COPIES];
    logic ar_copy_hit  [COPIES];
    logic aw_voted_hit;
    logic ar_voted_hit;

    assign aw_copy_hit[0] = aw_page_hit;
    assign ar_copy_hit[0] = ar_page_hit;

    for (genvar copy = 1; copy < COPIES; copy++) begin : g_copy
      hwd_region u_aw_copy_region (
          .i_page (i_aw_page[copy]),
          .i_base (i_region_base),
          .i_limit(i_region_limit),
          .i_en   (i_region_en),
          .o_hit  (aw_copy_hit[copy])
      );

      hwd_region u_ar_copy_region (
          .i_page (i_ar_page[copy]),
          .i_base (i_region_base),
          .i_limit(i_region_limit),
          .i_en   (i_region_en),
          .o_hit  (ar_copy_hit[copy])
      );
    end

    assign aw_voted_hit = (aw_copy_hit[0] & aw_copy_hit[1]) | (aw_copy_hit[0] & aw_copy_hit[2]) |
        (aw_copy_hit[1] & aw_copy_hit[2]);
    assign ar_voted_hit = (ar_copy_hit[0] & ar_copy_hit[1]) | (ar_copy_hit[0] & ar_copy_hit[2]) |
        (ar_copy_hit[1] & ar_copy_hit[2]);

    assign aw_ni_hit = i_lock ? aw_voted_hit : aw_page_hit;
    assign ar_ni_hit = i_lock ? ar_voted_hit : ar_page_hit;
  end else begin : g_region_single
    assign aw_ni_hit = aw_page_hit;
    assign ar_ni_hit = ar_page_hit;
  end

  // The decode is registered so that no ready depends on the address of
  // the same cycle. AXI4 keeps a waiting address stable, so the hit of the
  // previous cycle still belongs to a request that waited through it, and
  // only such a request is given a ready while any region is enabled.
  logic region_any_r;
  logic aw_wait_r;
  logic aw_wait_nxt;
  logic ar_wait_r;
  logic ar_wait_nxt;
  logic aw_hit_r;
  logic ar_hit_r;
  logic aw_held;
  logic ar_held;

  assign aw_held = aw_wait_r & aw_hit_r;
  assign ar_held = ar_wait_r & ar_hit_r;

  // One grant admits one held access. A read takes the grant first, and a
  // write held beside it stays pending for the next close.
  assign ar_ni_go = !region_any_r | (ar_wait_r & (!ar_hit_r | ni_grant_r));
  assign aw_ni_go = !region_any_r | (aw_wait_r & (!aw_hit_r | (ni_grant_r & !ar_held)));

  assign o_ni_pending = i_lock & !ni_grant_r & (aw_held | ar_held);

  // ==========================================================================
  // Credits
  // ==========================================================================
  logic aw_avail;
  logic w_avail;
  logic ar_avail;
  logic aw_ready;
  logic w_ready;
  logic ar_ready;
  logic aw_handshake;
  logic w_handshake;
  logic ar_handshake;

  hwd_chan_credit #(
      .CREDITS(CBUF_AW_CREDITS)
  ) u_aw_credit (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_take  (aw_handshake),
      .i_return(i_aw_credit),
      .i_drop  (i_aw_drop),
      .o_avail (aw_avail)
  );

  hwd_chan_credit #(
      .CREDITS(CBUF_W_CREDITS)
  ) u_w_credit (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_take  (w_handshake),
      .i_return(i_w_credit),
      .i_drop  (i_w_drop),
      .o_avail (w_avail)
  );

  hwd_chan_credit #(
      .CREDITS(CBUF_AR_CREDITS)
  ) u_ar_credit (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_take  (ar_handshake),
      .i_return(i_ar_credit),
      .i_drop  (i_ar_drop),
      .o_avail (ar_avail)
  );

  // ==========================================================================
  // Address and write data readies
  // ==========================================================================
  // A W beat is taken only for a burst whose AW is already accepted. AW never
  // waits for W, so a core that presents W first still makes progress.
  logic [BURST_CNT_W-1:0] bursts_r;
  logic [BURST_CNT_W-1:0] bursts_nxt;

  // An address still waiting when the halt is requested stays waiting, because
  // a core may halt with it presented and must issue it again after resume.
  logic address_allow;

  assign address_allow = lock_allow & !i_halt_req;

  assign aw_ready = address_allow & aw_avail & !i_aw_hold & aw_ni_go & (bursts_r != BURST_CNT_MAX);
  assign w_ready = lock_allow & w_avail & (bursts_r != '0);
  assign ar_ready = address_allow & ar_avail & ar_ni_go;

  assign aw_handshake = i_aw_valid & aw_ready;
  assign w_handshake = i_w_valid & w_ready;
  assign ar_handshake = i_ar_valid & ar_ready;

  assign o_aw_ni = aw_handshake & aw_held;
  assign o_ar_ni = ar_handshake & ar_held;

  always_comb begin
    bursts_nxt   = bursts_r + BURST_CNT_W'(aw_handshake) - BURST_CNT_W'(w_handshake & i_w_last);
    ni_grant_nxt = (ni_grant_r & !o_aw_ni & !o_ar_ni) | i_ni_allow;
    aw_wait_nxt  = i_aw_valid & !aw_handshake;
    ar_wait_nxt  = i_ar_valid & !ar_handshake;
    if (!i_core_rst_n) begin
      bursts_nxt   = '0;
      ni_grant_nxt = 1'b0;
      aw_wait_nxt  = 1'b0;
      ar_wait_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bursts_r     <= '0;
      ni_grant_r   <= 1'b0;
      aw_wait_r    <= 1'b0;
      ar_wait_r    <= 1'b0;
      aw_hit_r     <= 1'b0;
      ar_hit_r     <= 1'b0;
      region_any_r <= 1'b0;
    end else begin
      bursts_r     <= bursts_nxt;
      ni_grant_r   <= ni_grant_nxt;
      aw_wait_r    <= aw_wait_nxt;
      ar_wait_r    <= ar_wait_nxt;
      aw_hit_r     <= aw_ni_hit;
      ar_hit_r     <= ar_ni_hit;
      region_any_r <= |i_region_en;
    end
  end

  // ==========================================================================
  // B and R presentation
  // ==========================================================================
  logic           b_valid;
  logic [B_W-1:0] b_data;
  logic           b_taken;
  logic           r_valid;
  logic [R_W-1:0] r_data;
  logic           r_taken;

  logic           b_ready;
  logic           r_ready;

  hwd_chan_present #(
      .WIDTH(B_W)
  ) u_b_present (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_allow     (lock_allow),
      .i_flush     (!i_core_rst_n),
      .i_valid     (i_b_valid),
      .i_data      (i_b),
      .o_ready     (b_ready),
      .i_core_ready(i_b_ready),
      .o_valid     (b_valid),
      .o_data      (b_data),
      .o_taken     (b_taken)
  );

  hwd_chan_present #(
      .WIDTH(R_W)
  ) u_r_present (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_allow     (lock_allow),
      .i_flush     (!i_core_rst_n),
      .i_valid     (i_r_valid),
      .i_data      (i_r),
      .o_ready     (r_ready),
      .i_core_ready(i_r_ready),
      .o_valid     (r_valid),
      .o_data      (r_data),
      .o_taken     (r_taken)
  );

  always_comb begin
    o_rsp[0]          = '0;
    o_rsp[0].aw_ready = aw_ready;
    o_rsp[0].w_ready  = w_ready;
    o_rsp[0].b_valid  = b_valid;
    o_rsp[0].b        = axi_b_t'(b_data);
    o_rsp[0].ar_ready = ar_ready;
    o_rsp[0].r_valid  = r_valid;
    o_rsp[0].r        = axi_r_t'(r_data);
  end

  // ==========================================================================
  // TCM
  // ==========================================================================
  // Writes are refused while a fence copy is closed, so the undo log keeps
  // every word that a rollback has to restore.
  logic tcm_allow;
  logic tcm_handshake;

  assign tcm_allow = allow & !(i_tcm.we & !i_fence_open);

  always_comb begin
    o_tcm_req     = i_tcm;
    o_tcm_req.req = i_tcm.req & tcm_allow;
  end

  assign o_tcm_ready[0] = i_tcm_ready & tcm_allow;
  assign tcm_handshake  = o_tcm_req.req & o_tcm_ready[0];

  // ==========================================================================
  // Save and restore
  // ==========================================================================
  logic              save_handshake;
  logic              rest_valid;
  logic [REST_W-1:0] rest_data;
  logic              rest_taken;
  logic              rest_ready;

  // Save readies follow the capture window alone, because the sequencer keeps
  // the ports quiesced through the capture. The window never overlaps a
  // self-test.
  assign o_save_ready[0] = i_rst_n & i_core_rst_n & i_save_enable;
  assign save_handshake  = i_save_valid & o_save_ready[0];

  hwd_chan_present #(
      .WIDTH(REST_W)
  ) u_rest_present (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_allow     (allow),
      .i_flush     (!i_core_rst_n),
      .i_valid     (i_rest.valid),
      .i_data      ({i_rest.data, i_rest.last}),
      .o_ready     (rest_ready),
      .i_core_ready(i_rest_ready),
      .o_valid     (rest_valid),
      .o_data      (rest_data),
      .o_taken     (rest_taken)
  );

  assign o_rest[0] = '{valid: rest_valid, data: rest_data[REST_W-1:1], last: rest_data[0]};

  // ==========================================================================
  // Copies for cores 1 and 2
  // ==========================================================================
  // With three cores each core reads its own presentation registers and its
  // own ready gates, so a fault after the shared credit and commit-buffer
  // state reaches one core only and shows as its minority. The copies load
  // from the same beats and pop on the same voted readies. The handshakes
  // towards the commit buffer and the checkpoint engine, and the quiet
  // detect, take the majority of the three copies, so that one copy that
  // differs cannot take a beat from the other two.
  logic shown_b;
  logic shown_r;
  logic shown_rest;
  logic taken_b;
  logic taken_r;
  logic taken_rest;

  if (COPIES == 3) begin : g_copies
    logic b_ready_copy   [COPIES];
    logic b_valid_copy   [COPIES];
    logic b_taken_copy   [COPIES];
    logic r_ready_copy   [COPIES];
    logic r_valid_copy   [COPIES];
    logic r_taken_copy   [COPIES];
    logic rest_ready_copy[COPIES];
    logic rest_valid_copy[COPIES];
    logic rest_taken_copy[COPIES];

    assign b_ready_copy[0]    = b_ready;
    assign b_valid_copy[0]    = b_valid;
    assign b_taken_copy[0]    = b_taken;
    assign r_ready_copy[0]    = r_ready;
    assign r_valid_copy[0]    = r_valid;
    assign r_taken_copy[0]    = r_taken;
    assign rest_ready_copy[0] = rest_ready;
    assign rest_valid_copy[0] = rest_valid;
    assign rest_taken_copy[0] = rest_taken;

    for (genvar copy = 1; copy < COPIES; copy++) begin : g_copy
      logic [   B_W-1:0] b_data_copy;
      logic [   R_W-1:0] r_data_copy;
      logic [REST_W-1:0] rest_data_copy;
      (* keep *)
      logic              aw_ready_copy;
      (* keep *)
      logic              w_ready_copy;
      (* keep *)
      logic              ar_ready_copy;
      (* keep *)
      logic              tcm_ready_copy;
      (* keep *)
      logic              save_ready_copy;

      hwd_chan_present #(
          .WIDTH(B_W)
      ) u_b_copy (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_allow     (lock_allow),
          .i_flush     (!i_core_rst_n),
          .i_valid     (i_b_valid),
          .i_data      (i_b),
          .o_ready     (b_ready_copy[copy]),
          .i_core_ready(i_b_ready),
          .o_valid     (b_valid_copy[copy]),
          .o_data      (b_data_copy),
          .o_taken     (b_taken_copy[copy])
      );

      hwd_chan_present #(
          .WIDTH(R_W)
      ) u_r_copy (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_allow     (lock_allow),
          .i_flush     (!i_core_rst_n),
          .i_valid     (i_r_valid),
          .i_data      (i_r),
          .o_ready     (r_ready_copy[copy]),
          .i_core_ready(i_r_ready),
          .o_valid     (r_valid_copy[copy]),
          .o_data      (r_data_copy),
          .o_taken     (r_taken_copy[copy])
      );

      hwd_chan_present #(
          .WIDTH(REST_W)
      ) u_rest_copy (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_allow     (allow),
          .i_flush     (!i_core_rst_n),
          .i_valid     (i_rest.valid),
          .i_data      ({i_rest.data, i_rest.last}),
          .o_ready     (rest_ready_copy[copy]),
          .i_core_ready(i_rest_ready),
          .o_valid     (rest_valid_copy[copy]),
          .o_data      (rest_data_copy),
          .o_taken     (rest_taken_copy[copy])
      );

      assign aw_ready_copy = address_allow & aw_avail & !i_aw_hold & aw_ni_go &
          (bursts_r != BURST_CNT_MAX);
      assign w_ready_copy = lock_allow & w_avail & (bursts_r != '0);
      assign ar_ready_copy = address_allow & ar_avail & ar_ni_go;
      assign tcm_ready_copy = i_tcm_ready & tcm_allow;
      assign save_ready_copy = i_rst_n & i_core_rst_n & i_save_enable;

      always_comb begin
        o_rsp[copy]          = '0;
        o_rsp[copy].aw_ready = aw_ready_copy;
        o_rsp[copy].w_ready  = w_ready_copy;
        o_rsp[copy].b_valid  = b_valid_copy[copy];
        o_rsp[copy].b        = axi_b_t'(b_data_copy);
        o_rsp[copy].ar_ready = ar_ready_copy;
        o_rsp[copy].r_valid  = r_valid_copy[copy];
        o_rsp[copy].r        = axi_r_t'(r_data_copy);
      end

      assign o_tcm_ready[copy] = tcm_ready_copy;
      assign o_save_ready[copy] = save_ready_copy;
      assign o_rest[copy] = '{
              valid: rest_valid_copy[copy],
              data: rest_data_copy[REST_W-1:1],
              last: rest_data_copy[0]
          };
    end

    assign o_b_ready = (b_ready_copy[0] & b_ready_copy[1]) | (b_ready_copy[0] & b_ready_copy[2]) |
        (b_ready_copy[1] & b_ready_copy[2]);
    assign o_r_ready = (r_ready_copy[0] & r_ready_copy[1]) | (r_ready_copy[0] & r_ready_copy[2]) |
        (r_ready_copy[1] & r_ready_copy[2]);
    assign o_rest_ready = (rest_ready_copy[0] & rest_ready_copy[1]) |
        (rest_ready_copy[0] & rest_ready_copy[2]) | (rest_ready_copy[1] & rest_ready_copy[2]);

    assign shown_b = (b_valid_copy[0] & b_valid_copy[1]) | (b_valid_copy[0] & b_valid_copy[2]) |
        (b_valid_copy[1] & b_valid_copy[2]);
    assign shown_r = (r_valid_copy[0] & r_valid_copy[1]) | (r_valid_copy[0] & r_valid_copy[2]) |
        (r_valid_copy[1] & r_valid_copy[2]);
    assign shown_rest = (rest_valid_copy[0] & rest_valid_copy[1]) |
        (rest_valid_copy[0] & rest_valid_copy[2]) | (rest_valid_copy[1] & rest_valid_copy[2]);
    assign taken_b = (b_taken_copy[0] & b_taken_copy[1]) | (b_taken_copy[0] & b_taken_copy[2]) |
        (b_taken_copy[1] & b_taken_copy[2]);
    assign taken_r = (r_taken_copy[0] & r_taken_copy[1]) | (r_taken_copy[0] & r_taken_copy[2]) |
        (r_taken_copy[1] & r_taken_copy[2]);
    assign taken_rest = (rest_taken_copy[0] & rest_taken_copy[1]) |
        (rest_taken_copy[0] & rest_taken_copy[2]) | (rest_taken_copy[1] & rest_taken_copy[2]);
  end else begin : g_single
    assign o_b_ready    = b_ready;
    assign o_r_ready    = r_ready;
    assign o_rest_ready = rest_ready;
    assign shown_b      = b_valid;
    assign shown_r      = r_valid;
    assign shown_rest   = rest_valid;
    assign taken_b      = b_taken;
    assign taken_r      = r_taken;
    assign taken_rest   = rest_taken;
  end

  // ==========================================================================
  // Quiet detect
  // ==========================================================================
  // The count restarts on every core 0 handshake, coprocessor handshakes
  // included. Quiet needs S + CMP_LAT full cycles after the last one, so its
  // verdict is out before the self-test takes over the comparator inputs.
  logic               any_handshake;
  logic [QUIET_W-1:0] since_r;
  logic [QUIET_W-1:0] since_nxt;
  logic [QUIET_W-1:0] quiet_after;

  assign any_handshake = aw_handshake | w_handshake | ar_handshake | taken_b | taken_r |
      tcm_handshake | save_handshake | taken_rest | i_cop_handshake;

  always_comb begin
    since_nxt = since_r;
    if (since_r != QUIET_MAX) begin
      since_nxt = since_r + 1'b1;
    end
    if (any_handshake) begin
      since_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= QUIET_MAX;
    end else begin
      since_r <= since_nxt;
    end
  end

  assign quiet_after = QUIET_W'(i_skew) + QUIET_LAT;
  assign o_quiet = i_quiesce & !shown_b & !shown_r & !shown_rest & !i_cop_shown &
      (since_r >= quiet_after);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  logic any_ready;
  logic shown;
  logic port_handshake;

  assign any_ready = aw_ready | w_ready | ar_ready | o_tcm_req.req | o_tcm_ready[0] | o_b_ready |
      o_r_ready | o_rest_ready;
  assign shown = shown_b | shown_r | shown_rest;
  assign port_handshake = any_handshake & !save_handshake;

  a_ready_low_in_reset :
  assert property (!i_rst_n |-> !any_ready && !o_save_ready[0]);

  a_quiesce_no_ready :
  assert property (disable iff (!i_rst_n) i_quiesce |-> !any_ready);

  a_w_after_aw :
  assert property (disable iff (!i_rst_n) w_handshake |-> bursts_r != '0);

  a_aw_not_on_hold :
  assert property (disable iff (!i_rst_n) aw_ready |-> !i_aw_hold);

  a_ni_granted :
  assert property (disable iff (!i_rst_n) o_aw_ni || o_ar_ni |-> ni_grant_r);

  a_ni_one_per_grant :
  assert property (disable iff (!i_rst_n) !(o_aw_ni && o_ar_ni));

  // Readies rebuilt from the previous cycle
  // Every term below is a register or the value that the previous cycle
  // loaded into one, so a ready that followed the payload of its own cycle
  // would differ from it.
  logic region_any_past;
  logic aw_wait_past;
  logic ar_wait_past;
  logic aw_hit_past;
  logic ar_hit_past;
  logic grant_past;
  logic bursts_full_past;
  logic aw_ready_past;
  logic ar_ready_past;

  assign region_any_past = $past(|i_region_en);
  assign aw_wait_past = $past(i_aw_valid && !aw_handshake && i_core_rst_n);
  assign ar_wait_past = $past(i_ar_valid && !ar_handshake && i_core_rst_n);
  assign aw_hit_past = $past(aw_ni_hit);
  assign ar_hit_past = $past(ar_ni_hit);
  assign grant_past = $past(ni_grant_nxt);
  assign bursts_full_past = $past(bursts_nxt == BURST_CNT_MAX);

  assign aw_ready_past = address_allow && aw_avail && !i_aw_hold && !bursts_full_past &&
      (!region_any_past || (aw_wait_past && (!aw_hit_past ||
      (grant_past && !(ar_wait_past && ar_hit_past)))));

  assign ar_ready_past = address_allow && ar_avail &&
      (!region_any_past || (ar_wait_past && (!ar_hit_past || grant_past)));

  a_aw_ready_from_state :
  assert property (disable iff (!i_rst_n) $past(i_rst_n) |-> aw_ready == aw_ready_past);

  a_ar_ready_from_state :
  assert property (disable iff (!i_rst_n) $past(i_rst_n) |-> ar_ready == ar_ready_past);

  a_aw_ready_waited :
  assert property (disable iff (!i_rst_n) aw_ready && region_any_r |-> aw_wait_r);

  a_ar_ready_waited :
  assert property (disable iff (!i_rst_n) ar_ready && region_any_r |-> ar_wait_r);

  a_tcm_write_fenced :
  assert property (disable iff (!i_rst_n) o_tcm_req.req && o_tcm_req.we |-> i_fence_open);

  a_quiet_nothing_shown :
  assert property (disable iff (!i_rst_n) o_quiet |-> !shown && !port_handshake);

  // Region hit against the decode of the voted page
  if (COPIES == 3) begin : g_region_checks
    logic [AXI_ADDR_W-1:REGION_GRAIN] aw_page_vote;
    logic [AXI_ADDR_W-1:REGION_GRAIN] ar_page_vote;
    logic                             aw_pages_agree;
    logic                             ar_pages_agree;
    logic                             aw_vote_hit;
    logic                             ar_vote_hit;

    assign aw_page_vote = (i_aw_page[0] & i_aw_page[1]) | (i_aw_page[0] & i_aw_page[2]) |
        (i_aw_page[1] & i_aw_page[2]);
    assign ar_page_vote = (i_ar_page[0] & i_ar_page[1]) | (i_ar_page[0] & i_ar_page[2]) |
        (i_ar_page[1] & i_ar_page[2]);
    assign aw_pages_agree = i_aw_page[0] == i_aw_page[1] || i_aw_page[0] == i_aw_page[2] ||
        i_aw_page[1] == i_aw_page[2];
    assign ar_pages_agree = i_ar_page[0] == i_ar_page[1] || i_ar_page[0] == i_ar_page[2] ||
        i_ar_page[1] == i_ar_page[2];

    always_comb begin
      aw_vote_hit = 1'b0;
      ar_vote_hit = 1'b0;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        aw_vote_hit |= i_region_en[r] && aw_page_vote >= i_region_base[r] &&
            aw_page_vote <= i_region_limit[r];
        ar_vote_hit |= i_region_en[r] && ar_page_vote >= i_region_base[r] &&
            ar_page_vote <= i_region_limit[r];
      end
    end

    a_aw_hit_of_voted_page :
    assert property (disable iff (!i_rst_n) i_lock && aw_pages_agree |-> aw_ni_hit == aw_vote_hit);

    a_ar_hit_of_voted_page :
    assert property (disable iff (!i_rst_n) i_lock && ar_pages_agree |-> ar_ni_hit == ar_vote_hit);

    a_aw_hit_split :
    assert property (disable iff (!i_rst_n) !i_lock |-> aw_ni_hit == aw_page_hit);

    a_ar_hit_split :
    assert property (disable iff (!i_rst_n) !i_lock |-> ar_ni_hit == ar_page_hit);
  end
`endif

endmodule

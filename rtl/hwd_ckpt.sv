// ============================================================================
// hwd_ckpt.sv  Double-buffered checkpoint store with SECDED
// ============================================================================

module hwd_ckpt
  import hwd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Capture
    input  logic                         i_cap_start,
    input  logic                         i_save_valid,
    input  fwd_save_t                    i_save,
    output logic                         o_cap_open,
    output logic                         o_cap_done,
    input  logic                         i_commit,
    input  logic                         i_abort,
    // Restore
    input  logic                         i_rest_start,
    output rest_code_t                   o_rest,
    input  logic                         i_rest_ready,
    output logic                         o_rest_done,
    // Status
    output logic                         o_active,
    output logic       [STATE_CNT_W-1:0] o_active_words,
    output tr_t                          o_src_ce,
    output tr_t                          o_src_ue
);

  localparam int INDEX_W = $clog2(STATE_WORDS);
  localparam int FIFO_DEPTH = 2;
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [STATE_CNT_W-1:0] MAX_WORDS = STATE_CNT_W'(STATE_WORDS);
  localparam logic [FIFO_CNT_W-1:0] FIFO_FULL = FIFO_CNT_W'(FIFO_DEPTH);
  localparam logic [FIFO_CNT_W-1:0] FIFO_ONE = 1;

  // --------------------------------------------------------------------------
  // Buffer state
  // --------------------------------------------------------------------------
  logic                   active_r;
  logic [STATE_CNT_W-1:0] words_r     [2];
  logic                   open_r;
  logic                   captured_r;
  logic [STATE_CNT_W-1:0] cap_count_r;
  logic                   cap_write;
  logic                   cap_last;
  logic                   flip;

  assign cap_write = open_r && i_save_valid && cap_count_r < MAX_WORDS;
  assign cap_last  = cap_write && i_save.last;
  assign flip      = i_commit && captured_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      words_r[0]  <= '0;
      words_r[1]  <= '0;
      open_r      <= 1'b0;
      captured_r  <= 1'b0;
      cap_count_r <= '0;
      o_cap_done  <= 1'b0;
    end else begin
      o_cap_done <= cap_last && !i_abort;
      if (i_abort) begin
        open_r     <= 1'b0;
        captured_r <= 1'b0;
      end else if (i_cap_start) begin
        open_r      <= 1'b1;
        captured_r  <= 1'b0;
        cap_count_r <= '0;
      end else if (cap_write) begin
        cap_count_r <= cap_count_r + 1'b1;
        if (cap_last) begin
          open_r             <= 1'b0;
          captured_r         <= 1'b1;
          words_r[!active_r] <= cap_count_r + 1'b1;
        end
      end
      if (flip) begin
        active_r   <= !active_r;
        captured_r <= 1'b0;
      end
    end
  end

  assign o_cap_open     = open_r;
  assign o_active       = active_r;
  assign o_active_words = words_r[active_r];

  // --------------------------------------------------------------------------
  // Restore
  // --------------------------------------------------------------------------
  logic                   rest_busy_r;
  logic [STATE_CNT_W-1:0] issue_count_r;
  logic [STATE_CNT_W-1:0] pop_count_r;
  logic                   read_valid_r;
  logic [ FIFO_CNT_W-1:0] fifo_count_r;
  logic                   issue;
  logic                   pop;
  logic                   last_pop;
  logic                   empty_done_r;

  assign issue = rest_busy_r && issue_count_r < words_r[active_r] &&
      fifo_count_r + FIFO_CNT_W'(read_valid_r) - FIFO_CNT_W'(pop) < FIFO_FULL;
  assign pop = o_rest.valid && i_rest_ready;
  assign last_pop = pop && o_rest.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rest_busy_r   <= 1'b0;
      issue_count_r <= '0;
      pop_count_r   <= '0;
      read_valid_r  <= 1'b0;
      empty_done_r  <= 1'b0;
    end else begin
      read_valid_r <= issue && !i_abort;
      empty_done_r <= i_rest_start && !rest_busy_r && words_r[active_r] == '0 && !i_abort;
      // A recovery that starts during a restore drops it, so that the next
      // restore streams the checkpoint from its first word.
      if (i_abort) begin
        rest_busy_r <= 1'b0;
      end else if (i_rest_start && !rest_busy_r && words_r[active_r] != '0) begin
        rest_busy_r   <= 1'b1;
        issue_count_r <= '0;
        pop_count_r   <= '0;
      end else begin
        if (issue) issue_count_r <= issue_count_r + 1'b1;
        if (pop) pop_count_r <= pop_count_r + 1'b1;
        if (last_pop) rest_busy_r <= 1'b0;
      end
    end
  end

  assign o_rest_done = last_pop || empty_done_r;

  // --------------------------------------------------------------------------
  // Buffers
  // --------------------------------------------------------------------------
  logic [ECC_CODE_W-1:0] buffer_rdata[2];

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    localparam logic BUFFER_ID = buffer[0];

    logic write;
    logic read;

    assign write = cap_write && active_r != BUFFER_ID;
    assign read  = issue && active_r == BUFFER_ID;

    hwd_ram_sp #(
        .DEPTH(STATE_WORDS),
        .WIDTH(ECC_CODE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (write || read),
        .i_we   (write),
        .i_addr (write ? cap_count_r[INDEX_W-1:0] : issue_count_r[INDEX_W-1:0]),
        .i_wdata({i_save.check, i_save.data}),
        .o_rdata(buffer_rdata[buffer])
    );
  end

  // --------------------------------------------------------------------------
  // Check and output queue
  // --------------------------------------------------------------------------
  // Words leave with their stored check bits and each core decodes its own
  // copy. A data bit is corrected here as well, so that a buffer error and a
  // later one on the way to the cores do not add up to a double error. The
  // check bits are never formed again from the corrected word.
  logic [ ECC_CODE_W-1:0] read_code;
  logic                   read_last;
  logic [ ECC_DATA_W-1:0] read_corrected;
  logic                   read_single;
  logic                   read_double;
  logic [ ECC_CODE_W-1:0] fifo_code_r    [FIFO_DEPTH];
  logic                   fifo_last_r    [FIFO_DEPTH];
  logic                   ce_r;
  logic                   ue_r;
  logic                   rest_buffer_r;
  logic [STATE_CNT_W-1:0] read_index_r;

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rest_buffer_r <= active_r;
      read_index_r  <= issue_count_r;
    end
  end

  assign read_code = buffer_rdata[rest_buffer_r];
  assign read_last = read_index_r + 1'b1 == words_r[rest_buffer_r];

  hwd_secded_dec #(
      .ADDR_W(1)
  ) u_dec (
      .i_data  (read_code[ECC_DATA_W-1:0]),
      .i_check (read_code[ECC_CODE_W-1:ECC_DATA_W]),
      .i_addr  (read_last),
      .o_data  (read_corrected),
      .o_single(read_single),
      .o_double(read_double)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_count_r <= '0;
      ce_r         <= 1'b0;
      ue_r         <= 1'b0;
    end else begin
      if (i_abort) fifo_count_r <= '0;
      else fifo_count_r <= fifo_count_r + FIFO_CNT_W'(read_valid_r) - FIFO_CNT_W'(pop);
      ce_r <= read_valid_r && read_single;
      ue_r <= read_valid_r && read_double;
    end
  end

  // Two-entry queue, the head is always entry 0
  always_ff @(posedge i_clk) begin
    if (pop) begin
      fifo_code_r[0] <= fifo_code_r[1];
      fifo_last_r[0] <= fifo_last_r[1];
    end
    if (read_valid_r) begin
      if (fifo_count_r == '0 || (fifo_count_r == FIFO_ONE && pop)) begin
        fifo_code_r[0] <= {read_code[ECC_CODE_W-1:ECC_DATA_W], read_corrected};
        fifo_last_r[0] <= read_last;
      end else begin
        fifo_code_r[1] <= {read_code[ECC_CODE_W-1:ECC_DATA_W], read_corrected};
        fifo_last_r[1] <= read_last;
      end
    end
  end

  assign o_rest.valid = fifo_count_r != '0;
  assign o_rest.data = fifo_code_r[0];
  assign o_rest.last = fifo_last_r[0];

  assign o_src_ce = '{t: !ce_r, f: 1'b0};
  assign o_src_ue = '{t: !ue_r, f: 1'b0};

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count_r <= FIFO_FULL);

  a_rest_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rest.valid && !i_rest_ready && !i_abort |=> o_rest.valid && $stable(
      o_rest.data
  ) && $stable(
      o_rest.last
  ));

  a_no_capture_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r && i_save_valid |-> cap_count_r < MAX_WORDS);

  a_commit_after_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> captured_r);

  a_no_capture_during_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rest_busy_r |-> !cap_write);

  a_abort_drops_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !rest_busy_r && !o_rest.valid);

  a_pop_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> pop_count_r < words_r[active_r]);
`endif

endmodule

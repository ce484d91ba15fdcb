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
    output logic                         o_cap_fail,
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
    output logic                         o_stop,
    output tr_t                          o_src_ce,
    output tr_t                          o_src_ue,
    output tr_t                          o_src_ctl,
    output tr_t                          o_src_cap
);

  localparam int INDEX_W = $clog2(STATE_WORDS);
  localparam int FOLD_W = INDEX_W + 2;
  localparam int FIFO_DEPTH = 2;
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [STATE_CNT_W-1:0] MAX_WORDS = STATE_CNT_W'(STATE_WORDS);
  localparam logic [FIFO_CNT_W-1:0] FIFO_FULL = FIFO_CNT_W'(FIFO_DEPTH);
  localparam logic [FIFO_CNT_W-1:0] FIFO_ONE = 1;

  typedef logic [1:0][STATE_CNT_W-1:0] word_counts_t;

  // --------------------------------------------------------------------------
  // Buffer state, two copies
  // --------------------------------------------------------------------------
  // Copy 0 selects and bounds the RAM, copy 1 gives the buffer number and
  // the last flag of the code. Copy 0's word count takes the address count
  // and copy 1's the index count, so a skipped count shows as a difference.
  logic                           active_r;
  logic                           active_copy_r;
  logic                           captured_r;
  logic                           captured_copy_r;
  word_counts_t                   words_r;
  word_counts_t                   words_copy_r;
  logic                           open_r;
  logic         [STATE_CNT_W-1:0] cap_count_r;
  logic         [STATE_CNT_W-1:0] cap_index_r;
  logic                           cap_fault_r;
  logic                           cap_take;
  logic                           cap_write;
  logic                           cap_last;
  logic                           cap_bad;
  logic                           cap_clean;

  // A word that finds the address count at the end of the buffer is not
  // written, and the capture is failed rather than left open without its
  // last word.
  assign cap_take  = open_r && i_save_valid;
  assign cap_write = cap_take && cap_count_r < MAX_WORDS;
  assign cap_last  = cap_take && i_save.last;
  assign cap_clean = !cap_fault_r && !cap_bad;

  // Every register below loads only from its next state, which the
  // testbench holds or inverts to model a stuck or upset flop.
  logic                           active_nxt;
  logic                           active_copy_nxt;
  logic                           captured_nxt;
  logic                           captured_copy_nxt;
  word_counts_t                   words_nxt;
  word_counts_t                   words_copy_nxt;
  logic                           open_nxt;
  logic         [STATE_CNT_W-1:0] cap_count_nxt;
  logic         [STATE_CNT_W-1:0] cap_index_nxt;
  logic                           cap_fault_nxt;

  always_comb begin
    active_nxt        = active_r;
    active_copy_nxt   = active_copy_r;
    captured_nxt      = captured_r;
    captured_copy_nxt = captured_copy_r;
    words_nxt         = words_r;
    words_copy_nxt    = words_copy_r;
    open_nxt          = open_r;
    cap_count_nxt     = cap_count_r;
    cap_index_nxt     = cap_index_r;
    cap_fault_nxt     = cap_fault_r;
    if (i_abort) begin
      open_nxt          = 1'b0;
      captured_nxt      = 1'b0;
      captured_copy_nxt = 1'b0;
    end else if (i_cap_start) begin
      open_nxt          = 1'b1;
      captured_nxt      = 1'b0;
      captured_copy_nxt = 1'b0;
      cap_count_nxt     = '0;
      cap_index_nxt     = '0;
      cap_fault_nxt     = 1'b0;
    end else if (cap_take) begin
      if (cap_write) cap_count_nxt = cap_count_r + 1'b1;
      cap_index_nxt = cap_index_r + 1'b1;
      if (cap_bad) cap_fault_nxt = 1'b1;
      if (cap_last) begin
        open_nxt                       = 1'b0;
        captured_nxt                   = cap_clean;
        captured_copy_nxt              = cap_clean;
        words_nxt[!active_r]           = cap_count_r + 1'b1;
        words_copy_nxt[!active_copy_r] = cap_index_r + 1'b1;
      end
    end
    if (i_commit && captured_r) begin
      active_nxt   = !active_r;
      captured_nxt = 1'b0;
    end
    if (i_commit && captured_copy_r) begin
      active_copy_nxt   = !active_copy_r;
      captured_copy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r        <= 1'b0;
      active_copy_r   <= 1'b0;
      words_r         <= '0;
      words_copy_r    <= '0;
      open_r          <= 1'b0;
      captured_r      <= 1'b0;
      captured_copy_r <= 1'b0;
      cap_count_r     <= '0;
      cap_index_r     <= '0;
      cap_fault_r     <= 1'b0;
      o_cap_done      <= 1'b0;
      o_cap_fail      <= 1'b0;
    end else begin
      active_r        <= active_nxt;
      active_copy_r   <= active_copy_nxt;
      words_r         <= words_nxt;
      words_copy_r    <= words_copy_nxt;
      open_r          <= open_nxt;
      captured_r      <= captured_nxt;
      captured_copy_r <= captured_copy_nxt;
      cap_count_r     <= cap_count_nxt;
      cap_index_r     <= cap_index_nxt;
      cap_fault_r     <= cap_fault_nxt;
      o_cap_done      <= cap_last && !i_abort && cap_clean;
      o_cap_fail      <= cap_last && !i_abort && !cap_clean;
    end
  end

  assign o_cap_open     = open_r;
  assign o_active       = active_r;
  assign o_active_words = words_r[active_r];

  // --------------------------------------------------------------------------
  // Capture check and fold
  // --------------------------------------------------------------------------
  // Every word is checked against its own data and last flag as it arrives.
  // A word whose two check-bit sets differed in the channel carries an even
  // syndrome, so it fails here like a word upset on the way.
  logic [ECC_CHECK_W-1:0] cap_check;
  logic [ECC_CHECK_W-1:0] cap_fold;
  logic [ ECC_CODE_W-1:0] cap_code;

  hwd_secded_enc #(
      .ADDR_W(1)
  ) u_cap_enc (
      .i_data (i_save.data),
      .i_addr (i_save.last),
      .o_check(cap_check)
  );

  assign cap_bad = cap_check != i_save.check || !cap_write;

  // Buffer and index columns only, added to the channel's check bits
  hwd_secded_enc #(
      .ADDR_W(FOLD_W)
  ) u_cap_fold (
      .i_data ('0),
      .i_addr ({cap_index_r[INDEX_W-1:0], !active_copy_r, 1'b0}),
      .o_check(cap_fold)
  );

  assign cap_code = {i_save.check ^ cap_fold, i_save.data};

  // --------------------------------------------------------------------------
  // Restore
  // --------------------------------------------------------------------------
  logic                   rest_busy_r;
  logic [STATE_CNT_W-1:0] issue_count_r;
  logic [STATE_CNT_W-1:0] rest_index_r;
  logic [STATE_CNT_W-1:0] pop_count_r;
  logic                   read_valid_r;
  logic [ FIFO_CNT_W-1:0] fifo_count_r;
  logic                   issue;
  logic                   issue_end;
  logic                   pop;
  logic                   last_pop;
  logic                   empty_done_r;

  assign issue = rest_busy_r && issue_count_r < words_r[active_r] &&
      fifo_count_r + FIFO_CNT_W'(read_valid_r) - FIFO_CNT_W'(pop) < FIFO_FULL;
  assign issue_end = rest_busy_r && issue_count_r >= words_r[active_r];
  assign pop = o_rest.valid && i_rest_ready;
  assign last_pop = pop && o_rest.last;

  logic                   rest_busy_nxt;
  logic [STATE_CNT_W-1:0] issue_count_nxt;
  logic [STATE_CNT_W-1:0] rest_index_nxt;
  logic [STATE_CNT_W-1:0] pop_count_nxt;

  // A recovery that starts during a restore drops it, so that the next
  // restore streams the checkpoint from its first word.
  always_comb begin
    rest_busy_nxt   = rest_busy_r;
    issue_count_nxt = issue_count_r;
    rest_index_nxt  = rest_index_r;
    pop_count_nxt   = pop_count_r;
    if (i_abort) begin
      rest_busy_nxt = 1'b0;
    end else if (i_rest_start && !rest_busy_r && words_r[active_r] != '0) begin
      rest_busy_nxt   = 1'b1;
      issue_count_nxt = '0;
      rest_index_nxt  = '0;
      pop_count_nxt   = '0;
    end else begin
      if (issue) issue_count_nxt = issue_count_r + 1'b1;
      if (read_valid_r) rest_index_nxt = rest_index_r + 1'b1;
      if (pop) pop_count_nxt = pop_count_r + 1'b1;
      if (last_pop) rest_busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rest_busy_r   <= 1'b0;
      issue_count_r <= '0;
      rest_index_r  <= '0;
      pop_count_r   <= '0;
      read_valid_r  <= 1'b0;
      empty_done_r  <= 1'b0;
    end else begin
      rest_busy_r   <= rest_busy_nxt;
      issue_count_r <= issue_count_nxt;
      rest_index_r  <= rest_index_nxt;
      pop_count_r   <= pop_count_nxt;
      read_valid_r  <= issue && !i_abort;
      empty_done_r  <= i_rest_start && !rest_busy_r && words_r[active_r] == '0 && !i_abort;
    end
  end

  assign o_rest_done = last_pop || empty_done_r;

  // --------------------------------------------------------------------------
  // Buffers
  // --------------------------------------------------------------------------
  logic [ECC_CODE_W-1:0] buffer_rdata[2];

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    localparam logic BUFFER_ID = buffer[0];

    logic               write;
    logic               read;
    logic [INDEX_W-1:0] address;

    assign write   = cap_write && active_r != BUFFER_ID;
    assign read    = issue && active_r == BUFFER_ID;
    assign address = write ? cap_count_r[INDEX_W-1:0] : issue_count_r[INDEX_W-1:0];

    hwd_ram_sp #(
        .DEPTH(STATE_WORDS),
        .WIDTH(ECC_CODE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (write || read),
        .i_we   (write),
        .i_addr (address),
        .i_wdata(cap_code),
        .o_rdata(buffer_rdata[buffer])
    );
  end

  // --------------------------------------------------------------------------
  // Check and output queue
  // --------------------------------------------------------------------------
  // Words leave with their stored check bits and each core decodes its own
  // copy. A data bit is corrected here as well, so that a buffer error and a
  // later one on the way to the cores do not add up to a double error. The
  // check bits are never formed again from the corrected word, only the
  // buffer and index columns are taken out.
  logic [ ECC_CODE_W-1:0] read_code;
  logic                   read_last;
  logic [     FOLD_W-1:0] read_fold_addr;
  logic [ECC_CHECK_W-1:0] read_fold;
  logic [ECC_CHECK_W-1:0] read_check;
  logic [ ECC_DATA_W-1:0] read_corrected;
  logic                   read_single;
  logic                   read_double;
  logic [ ECC_CODE_W-1:0] fifo_code_r    [FIFO_DEPTH];
  logic                   fifo_last_r    [FIFO_DEPTH];
  logic                   ce_r;
  logic                   ue_r;
  logic                   rest_buffer_r;

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rest_buffer_r <= active_r;
    end
  end

  assign read_code = buffer_rdata[rest_buffer_r];
  assign read_last = rest_index_r + 1'b1 == words_copy_r[active_copy_r];
  assign read_fold_addr = {rest_index_r[INDEX_W-1:0], active_copy_r, read_last};

  hwd_secded_dec #(
      .ADDR_W(FOLD_W)
  ) u_dec (
      .i_data  (read_code[ECC_DATA_W-1:0]),
      .i_check (read_code[ECC_CODE_W-1:ECC_DATA_W]),
      .i_addr  (read_fold_addr),
      .o_data  (read_corrected),
      .o_single(read_single),
      .o_double(read_double)
  );

  hwd_secded_enc #(
      .ADDR_W(FOLD_W)
  ) u_rest_fold (
      .i_data ('0),
      .i_addr ({read_fold_addr[FOLD_W-1:1], 1'b0}),
      .o_check(read_fold)
  );

  assign read_check = read_code[ECC_CODE_W-1:ECC_DATA_W] ^ read_fold;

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
        fifo_code_r[0] <= {read_check, read_corrected};
        fifo_last_r[0] <= read_last;
      end else begin
        fifo_code_r[1] <= {read_check, read_corrected};
        fifo_last_r[1] <= read_last;
      end
    end
  end

  assign o_rest.valid = fifo_count_r != '0;
  assign o_rest.data  = fifo_code_r[0];
  assign o_rest.last  = fifo_last_r[0];

  // --------------------------------------------------------------------------
  // Control compare and stop
  // --------------------------------------------------------------------------
  // A restore that runs out of words before its last flag has lost a count,
  // and so has one whose two counts differ at the final handshake. Either
  // stops the sequencer, as does any uncorrectable word or copy difference.
  logic ctl_differ;
  logic ctl_differ_r;
  logic count_fault;
  logic stop_r;
  logic cap_bad_r;

  assign ctl_differ = active_r != active_copy_r || captured_r != captured_copy_r ||
      words_r != words_copy_r;

  assign count_fault = (last_pop && issue_count_r != rest_index_r) ||
      (issue_end && !read_valid_r && fifo_count_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_differ_r <= 1'b0;
      stop_r       <= 1'b0;
      cap_bad_r    <= 1'b0;
    end else begin
      ctl_differ_r <= ctl_differ;
      cap_bad_r    <= cap_take && cap_bad;
      if (ctl_differ_r || ue_r || count_fault) stop_r <= 1'b1;
    end
  end

  assign o_stop    = stop_r;

  assign o_src_ce  = '{t: !ce_r, f: 1'b0};
  assign o_src_ue  = '{t: !ue_r, f: 1'b0};
  assign o_src_ctl = '{t: !ctl_differ_r, f: 1'b0};
  assign o_src_cap = '{t: !cap_bad_r, f: 1'b0};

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_take |-> cap_write);

  a_commit_after_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> captured_r);

  a_no_capture_during_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rest_busy_r |-> !cap_take);

  a_abort_drops_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !rest_busy_r && !o_rest.valid);

  a_pop_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> pop_count_r < words_r[active_r]);

  a_copies_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ctl_differ);

  a_capture_ends_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_cap_done && o_cap_fail));

  a_failed_capture_not_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cap_fail |-> !captured_r);

  a_counts_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rest_busy_r |-> issue_count_r == rest_index_r + STATE_CNT_W'(read_valid_r));
`endif

endmodule

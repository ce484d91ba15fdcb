// ============================================================================
// hwd_undo.sv  TCM undo log with logged-word filter and replay
// ============================================================================

module hwd_undo
  import hwd_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Write lookup and old word
    input  logic                  i_look_valid,
    input  logic [TCM_ADDR_W-1:0] i_look_addr,
    input  logic [ECC_CODE_W-1:0] i_old_code,
    input  logic [      SKEW_W:0] i_queued,
    output logic                  o_hold,
    // Epoch control
    input  logic                  i_commit,
    input  logic                  i_replay,
    input  logic                  i_scrub_idle,
    output logic                  o_replay_busy,
    output logic                  o_replay_done,
    // Replay writes
    output logic                  o_replay_valid,
    output logic [TCM_ADDR_W-1:0] o_replay_addr,
    output logic [ECC_CODE_W-1:0] o_replay_code,
    // Status
    input  logic [UNDO_PTR_W-1:0] i_undo_hw,
    output logic                  o_undo_hw,
    output logic [UNDO_PTR_W-1:0] o_undo_count,
    output logic                  o_init_busy,
    output logic                  o_ce,
    output logic                  o_ue
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int FILTER_W = 64;
  localparam int BIT_W = $clog2(FILTER_W);
  localparam int FILTER_ROWS = TCM_WORDS / FILTER_W;
  localparam int FILTER_ROW_W = $clog2(FILTER_ROWS);
  localparam int INDEX_W = $clog2(UNDO_ENTRIES);
  localparam int FIELD_W = TCM_ADDR_W + ECC_CHECK_W;
  localparam int PAYLOAD_W = ECC_DATA_W + FIELD_W;
  localparam int ENTRY_W = PAYLOAD_W + ECC_CHECK_W;
  localparam int DRAIN_CYCLES = 2;
  localparam int FLUSH_CYCLES = 2;
  localparam logic [UNDO_PTR_W-1:0] FULL = UNDO_PTR_W'(UNDO_ENTRIES);
  localparam logic [UNDO_PTR_W-1:0] ONE = 1;

  typedef enum logic [2:0] {
    REPLAY_IDLE,
    REPLAY_DRAIN,
    REPLAY_READ,
    REPLAY_FLUSH,
    REPLAY_DONE
  } replay_state_e;

  // --------------------------------------------------------------------------
  // Filter bank state
  // --------------------------------------------------------------------------
  // The active bank takes the marks of this epoch, and the spare bank is
  // cleared in the background. An active bank that was not clear when it was
  // switched in is not trusted, and every write is then logged.
  logic                    init_r;
  logic [FILTER_ROW_W-1:0] clear_row_r;
  logic                    spare_clean_r;
  logic                    active_r;
  logic                    trusted_r;
  logic                    swap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r        <= 1'b1;
      clear_row_r   <= '0;
      spare_clean_r <= 1'b0;
      active_r      <= 1'b0;
      trusted_r     <= 1'b0;
    end else if (swap) begin
      clear_row_r   <= '0;
      spare_clean_r <= 1'b0;
      active_r      <= !active_r;
      trusted_r     <= spare_clean_r;
    end else if (init_r || !spare_clean_r) begin
      clear_row_r <= clear_row_r + 1'b1;
      if (&clear_row_r) begin
        init_r        <= 1'b0;
        spare_clean_r <= 1'b1;
        if (init_r) trusted_r <= 1'b1;
      end
    end
  end

  assign o_init_busy = init_r;

  // --------------------------------------------------------------------------
  // Filter lookup
  // --------------------------------------------------------------------------
  logic                    look_valid_r;
  logic [  TCM_ADDR_W-1:0] look_addr_r;
  logic                    look_bank_r;
  logic [FILTER_ROW_W-1:0] look_row;
  logic [FILTER_ROW_W-1:0] mark_row;
  logic [       BIT_W-1:0] mark_bit;
  logic [    FILTER_W-1:0] filter_rdata [2];
  logic [    FILTER_W-1:0] row_data;
  logic [    FILTER_W-1:0] mark_data;
  logic                    need_entry;
  logic                    last_valid_r;
  logic                    last_bank_r;
  logic [FILTER_ROW_W-1:0] last_row_r;
  logic [    FILTER_W-1:0] last_data_r;

  assign look_row = i_look_addr[TCM_ADDR_W-1:BIT_W];
  assign mark_row = look_addr_r[TCM_ADDR_W-1:BIT_W];
  assign mark_bit = look_addr_r[BIT_W-1:0];

  // The row written in the previous cycle was read before that write landed
  assign row_data = (last_valid_r && last_bank_r == look_bank_r && last_row_r == mark_row) ?
      last_data_r : filter_rdata[look_bank_r];
  assign mark_data = row_data | ({{(FILTER_W - 1) {1'b0}}, 1'b1} << mark_bit);
  assign need_entry = look_valid_r && !(trusted_r && row_data[mark_bit]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
      last_valid_r <= 1'b0;
    end else begin
      look_valid_r <= i_look_valid;
      last_valid_r <= look_valid_r && !swap;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_look_valid) begin
      look_addr_r <= i_look_addr;
      look_bank_r <= active_r;
    end
    if (look_valid_r) begin
      last_bank_r <= look_bank_r;
      last_row_r  <= mark_row;
      last_data_r <= mark_data;
    end
  end

  // --------------------------------------------------------------------------
  // Filter banks
  // --------------------------------------------------------------------------
  for (genvar bank = 0; bank < 2; bank++) begin : g_filter
    logic                    wen;
    logic [FILTER_ROW_W-1:0] waddr;
    logic [    FILTER_W-1:0] wdata;
    logic                    marking;

    localparam logic BANK_ID = bank[0];

    assign marking = look_valid_r && look_bank_r == BANK_ID;
    assign wen = marking || init_r || (!spare_clean_r && active_r != BANK_ID);
    assign waddr = marking ? mark_row : clear_row_r;
    assign wdata = marking ? mark_data : '0;

    hwd_ram_1r1w #(
        .DEPTH(FILTER_ROWS),
        .WIDTH(FILTER_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_wen  (wen),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_ren  (i_look_valid && active_r == BANK_ID),
        .i_raddr(look_row),
        .o_rdata(filter_rdata[bank])
    );
  end

  // --------------------------------------------------------------------------
  // Log
  // --------------------------------------------------------------------------
  replay_state_e                  state_r;
  logic          [UNDO_PTR_W-1:0] count_r;
  logic          [UNDO_PTR_W-1:0] timer_r;
  logic                           entry_valid_r;
  logic          [   INDEX_W-1:0] entry_index_r;
  logic          [   ENTRY_W-1:0] entry_r;
  logic                           clear_log;
  logic                           replay_read;
  logic          [   INDEX_W-1:0] read_index;
  logic          [   ENTRY_W-1:0] log_rdata;

  assign clear_log   = i_commit || state_r == REPLAY_DONE;
  assign swap        = clear_log;
  assign replay_read = state_r == REPLAY_READ;
  assign read_index  = INDEX_W'(count_r - 1'b1);

  // Free entries no more than the writes in flight, queued ones included
  assign o_hold      = count_r + UNDO_PTR_W'(look_valid_r) + UNDO_PTR_W'(i_queued) >= FULL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      entry_valid_r <= 1'b0;
    end else begin
      entry_valid_r <= need_entry && !clear_log;
      if (clear_log) count_r <= '0;
      else if (replay_read) count_r <= count_r - 1'b1;
      else if (need_entry) count_r <= count_r + 1'b1;
    end
  end

  // The old word is kept as read, so an entry carries check bits of its own
  // over the address and all 72 bits of the code word
  logic [    FIELD_W-1:0] entry_field;
  logic [ECC_CHECK_W-1:0] entry_check;

  assign entry_field = {look_addr_r, i_old_code[ECC_CODE_W-1:ECC_DATA_W]};

  hwd_secded_enc #(
      .ADDR_W(FIELD_W)
  ) u_entry_enc (
      .i_data (i_old_code[ECC_DATA_W-1:0]),
      .i_addr (entry_field),
      .o_check(entry_check)
  );

  always_ff @(posedge i_clk) begin
    if (need_entry) begin
      entry_index_r <= INDEX_W'(count_r);
      entry_r       <= {entry_check, entry_field, i_old_code[ECC_DATA_W-1:0]};
    end
  end

  hwd_ram_sp #(
      .DEPTH(UNDO_ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_log (
      .i_clk  (i_clk),
      .i_en   (entry_valid_r || replay_read),
      .i_we   (entry_valid_r),
      .i_addr (entry_valid_r ? entry_index_r : read_index),
      .i_wdata(entry_r),
      .o_rdata(log_rdata)
  );

  assign o_undo_count = count_r;
  // A mark of 0 acts as a mark of 1, so a store enters the empty log.
  assign o_undo_hw    = (count_r != '0) && (count_r >= i_undo_hw);

  // --------------------------------------------------------------------------
  // Replay
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= REPLAY_IDLE;
      timer_r <= '0;
    end else begin
      case (state_r)
        REPLAY_IDLE: begin
          if (i_replay) begin
            state_r <= REPLAY_DRAIN;
            timer_r <= UNDO_PTR_W'(DRAIN_CYCLES - 1);
          end
        end
        // Writes still queued are logged first, and the scrubber and its
        // write-backs must be done before the old words go back
        REPLAY_DRAIN: begin
          if (i_queued != '0) begin
            timer_r <= UNDO_PTR_W'(DRAIN_CYCLES - 1);
          end else if (timer_r != '0) begin
            timer_r <= timer_r - 1'b1;
          end else if (i_scrub_idle) begin
            state_r <= count_r == '0 ? REPLAY_FLUSH : REPLAY_READ;
            timer_r <= UNDO_PTR_W'(FLUSH_CYCLES - 1);
          end
        end
        REPLAY_READ: begin
          if (count_r == ONE) state_r <= REPLAY_FLUSH;
        end
        REPLAY_FLUSH: begin
          timer_r <= timer_r - 1'b1;
          if (timer_r == '0) state_r <= REPLAY_DONE;
        end
        REPLAY_DONE: state_r <= REPLAY_IDLE;
        default: state_r <= REPLAY_IDLE;
      endcase
    end
  end

  assign o_replay_busy = state_r != REPLAY_IDLE || i_replay;
  assign o_replay_done = state_r == REPLAY_DONE;

  // --------------------------------------------------------------------------
  // Entry check and correction
  // --------------------------------------------------------------------------
  // Every payload bit of the entry is corrected, address and stored check
  // bits included. Each column is taken from the encoder itself.
  logic                   read_valid_r;
  logic [  PAYLOAD_W-1:0] payload;
  logic [ECC_CHECK_W-1:0] stored_check;
  logic [ECC_CHECK_W-1:0] expected_check;
  logic [ECC_CHECK_W-1:0] syndrome;
  logic [  PAYLOAD_W-1:0] flip;
  logic [  PAYLOAD_W-1:0] entry_payload;
  logic                   check_bit;
  logic                   entry_single;
  logic                   entry_double;

  assign payload      = log_rdata[PAYLOAD_W-1:0];
  assign stored_check = log_rdata[ENTRY_W-1:PAYLOAD_W];

  hwd_secded_enc #(
      .ADDR_W(FIELD_W)
  ) u_entry_check (
      .i_data (payload[ECC_DATA_W-1:0]),
      .i_addr (payload[PAYLOAD_W-1:ECC_DATA_W]),
      .o_check(expected_check)
  );

  assign syndrome = expected_check ^ stored_check;

  for (genvar bit_index = 0; bit_index < PAYLOAD_W; bit_index++) begin : g_column
    logic [  PAYLOAD_W-1:0] unit;
    logic [ECC_CHECK_W-1:0] column;

    assign unit = PAYLOAD_W'(1) << bit_index;

    hwd_secded_enc #(
        .ADDR_W(FIELD_W)
    ) u_column (
        .i_data (unit[ECC_DATA_W-1:0]),
        .i_addr (unit[PAYLOAD_W-1:ECC_DATA_W]),
        .o_check(column)
    );

    assign flip[bit_index] = syndrome == column;
  end

  assign check_bit     = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign entry_payload = payload ^ flip;
  assign entry_single  = |flip || check_bit;
  assign entry_double  = syndrome != '0 && !entry_single;

  // The old code word goes back exactly as it was read, so a word that was
  // uncorrectable before the epoch stays so and raises nothing here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r   <= 1'b0;
      o_replay_valid <= 1'b0;
      o_ce           <= 1'b0;
      o_ue           <= 1'b0;
    end else begin
      read_valid_r   <= replay_read;
      o_replay_valid <= read_valid_r && !entry_double;
      o_ce           <= read_valid_r && entry_single;
      o_ue           <= read_valid_r && entry_double;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      o_replay_addr <= entry_payload[PAYLOAD_W-1:ECC_CODE_W];
      o_replay_code <= entry_payload[ECC_CODE_W-1:0];
    end
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) need_entry |-> count_r < FULL);

  a_no_log_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != REPLAY_IDLE && state_r != REPLAY_DRAIN |-> !i_look_valid);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL);

  a_done_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_replay_done |=> count_r == '0);

  a_bad_entry_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r && entry_double |=> !o_replay_valid);

  a_drain_until_scrub_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == REPLAY_DRAIN && !i_scrub_idle |=> state_r == REPLAY_DRAIN);

  a_one_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r |-> $onehot0(flip));
`endif

endmodule

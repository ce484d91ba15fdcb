// ============================================================================
// hwd_tcm_bank.sv  TCM bank with read-modify-write and forwarding
// ============================================================================

module hwd_tcm_bank
  import hwd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Access slot
    input  logic                       i_op_valid,
    input  logic                       i_op_write,
    input  logic                       i_op_scrub,
    input  logic                       i_op_repair,
    input  logic [     TCM_ADDR_W-1:0] i_op_addr,
    input  logic [     TCM_DATA_W-1:0] i_op_wdata,
    input  logic [     TCM_STRB_W-1:0] i_op_wstrb,
    // Check path source of a write
    input  logic [     TCM_ADDR_W-1:0] i_copy_addr,
    input  logic [     TCM_DATA_W-1:0] i_copy_wdata,
    input  logic [     TCM_STRB_W-1:0] i_copy_wstrb,
    // Drops the write in the merge stage, for a write enable that differed
    input  logic                       i_cancel,
    // Whole-word write without a read
    input  logic                       i_direct_valid,
    input  logic [TCM_BANK_ADDR_W-1:0] i_direct_row,
    input  logic [     TCM_DATA_W-1:0] i_direct_data,
    input  logic [    ECC_CHECK_W-1:0] i_direct_check,
    // Status and data
    output logic                       o_busy,
    output logic                       o_merging,
    output logic [     ECC_CODE_W-1:0] o_code,
    output logic [     ECC_CODE_W-1:0] o_old_code,
    output logic                       o_ce,
    output logic                       o_ue,
    output logic                       o_differ,
    output logic                       o_req_differ,
    output logic                       o_writeback
);

  localparam int BYTE_W = 8;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic                       rmw_valid_r;
  logic                       rmw_scrub_r;
  logic                       rmw_repair_r;
  logic [     TCM_ADDR_W-1:0] rmw_addr_r;
  logic [     TCM_DATA_W-1:0] rmw_wdata_r;
  logic [     TCM_STRB_W-1:0] rmw_wstrb_r;
  logic                       rmw_forward_r;
  logic                       rmw_cancel_r;
  logic [     TCM_ADDR_W-1:0] copy_addr_r;
  logic [     TCM_DATA_W-1:0] copy_wdata_r;
  logic [     TCM_STRB_W-1:0] copy_wstrb_r;
  logic                       read_forward_r;
  logic                       pend_write_r;
  logic                       pend_scrub_r;
  logic [TCM_BANK_ADDR_W-1:0] pend_row_r;
  logic [     TCM_DATA_W-1:0] pend_data_r;
  logic [    ECC_CHECK_W-1:0] pend_check_r;

  logic                       rmw_op;
  logic                       same_word;
  logic                       pend_write_nxt;
  logic [     ECC_CODE_W-1:0] ram_rdata;
  logic [     TCM_DATA_W-1:0] pend_data;
  logic [     ECC_CODE_W-1:0] pend_code;

  assign rmw_op    = i_op_valid && (i_op_write || i_op_scrub);
  assign same_word = rmw_valid_r && rmw_addr_r == i_op_addr;
  assign o_busy    = pend_write_r;
  assign o_merging = rmw_valid_r;

  // Forcing point of the fault campaign
  assign pend_data = pend_data_r;
  assign pend_code = {pend_check_r, pend_data};

  // --------------------------------------------------------------------------
  // Array
  // --------------------------------------------------------------------------
  logic                       ram_en;
  logic                       ram_we;
  logic [TCM_BANK_ADDR_W-1:0] ram_addr;
  logic [     ECC_CODE_W-1:0] ram_wdata;

  always_comb begin
    ram_en    = i_op_valid || pend_write_r || i_direct_valid;
    ram_we    = pend_write_r || i_direct_valid;
    ram_addr  = i_op_addr[TCM_HALF_BIT-1:2];
    ram_wdata = {i_direct_check, i_direct_data};
    if (pend_write_r) begin
      ram_addr  = pend_row_r;
      ram_wdata = pend_code;
    end else if (i_direct_valid) begin
      ram_addr = i_direct_row;
    end
  end

  hwd_ram_sp #(
      .DEPTH(TCM_BANK_WORDS),
      .WIDTH(ECC_CODE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Read return
  // --------------------------------------------------------------------------
  // A read issued while the word is being merged takes the merge result,
  // because the array still holds the old word.
  assign o_code     = read_forward_r ? pend_code : ram_rdata;
  assign o_old_code = rmw_forward_r ? pend_code : ram_rdata;

  // --------------------------------------------------------------------------
  // Merge stage
  // --------------------------------------------------------------------------
  logic [ TCM_DATA_W-1:0] data_decoded;
  logic [ TCM_DATA_W-1:0] copy_decoded;
  logic [ TCM_DATA_W-1:0] old_data;
  logic [ TCM_DATA_W-1:0] copy_old_data;
  logic                   data_single;
  logic                   data_double;
  logic                   copy_single;
  logic                   copy_double;
  logic                   old_single;
  logic                   old_double;
  logic [ TCM_DATA_W-1:0] merged;
  logic [ TCM_DATA_W-1:0] copy_merged;
  logic [ECC_CHECK_W-1:0] merged_check;
  logic [ECC_CHECK_W-1:0] copy_check;
  logic [ECC_CHECK_W-1:0] new_check;
  logic                   paths_differ;
  logic                   request_differ;
  logic                   request_drop;
  logic                   write_drop;
  logic                   forward;
  logic                   mark;
  logic                   partial;
  logic                   cancel;

  // Each path decodes the old word in its own decoder, so that no decoded
  // word is shared by the data bits and the check bits.
  hwd_secded_dec #(
      .ADDR_W(TCM_ADDR_W)
  ) u_dec (
      .i_data  (o_old_code[TCM_DATA_W-1:0]),
      .i_check (o_old_code[ECC_CODE_W-1:TCM_DATA_W]),
      .i_addr  (rmw_addr_r),
      .o_data  (data_decoded),
      .o_single(data_single),
      .o_double(data_double)
  );

  hwd_secded_dec #(
      .ADDR_W(TCM_ADDR_W)
  ) u_copy_dec (
      .i_data  (o_old_code[TCM_DATA_W-1:0]),
      .i_check (o_old_code[ECC_CODE_W-1:TCM_DATA_W]),
      .i_addr  (copy_addr_r),
      .o_data  (copy_decoded),
      .o_single(copy_single),
      .o_double(copy_double)
  );

  // Forcing points of the fault campaign
  assign old_data      = data_decoded;
  assign copy_old_data = copy_decoded;

  assign old_single    = data_single || copy_single;
  assign old_double    = data_double || copy_double;

  // Data bits
  always_comb begin
    merged = old_data;
    for (int byte_index = 0; byte_index < TCM_STRB_W; byte_index++) begin
      if (rmw_wstrb_r[byte_index]) begin
        merged[byte_index*BYTE_W+:BYTE_W] = rmw_wdata_r[byte_index*BYTE_W+:BYTE_W];
      end
    end
  end

  hwd_secded_enc #(
      .ADDR_W(TCM_ADDR_W)
  ) u_enc (
      .i_data (merged),
      .i_addr (rmw_addr_r),
      .o_check(merged_check)
  );

  // Check bits, merged a second time from the copy
  always_comb begin
    copy_merged = copy_old_data;
    for (int byte_index = 0; byte_index < TCM_STRB_W; byte_index++) begin
      if (copy_wstrb_r[byte_index]) begin
        copy_merged[byte_index*BYTE_W+:BYTE_W] = copy_wdata_r[byte_index*BYTE_W+:BYTE_W];
      end
    end
  end

  hwd_secded_enc #(
      .ADDR_W(TCM_ADDR_W)
  ) u_copy_enc (
      .i_data (copy_merged),
      .i_addr (copy_addr_r),
      .o_check(copy_check)
  );

  // The copy's check bits are stored. When they differ from the data bits'
  // own, the word would read as a correctable error and be corrected towards
  // either copy, so it is stored uncorrectable instead. Two check bits are
  // inverted over the data bits' own check bits, which gives an even-weight
  // syndrome. A partial write over an uncorrectable word is marked the same
  // way.
  assign partial = !rmw_scrub_r && !(&rmw_wstrb_r);
  assign paths_differ = merged_check != copy_check;
  assign mark = paths_differ || (old_double && partial);
  assign new_check = (paths_differ ? merged_check : copy_check) ^
      {{(ECC_CHECK_W - 2) {1'b0}}, {2{mark}}};

  // Core 0's address and strobes against the copy
  assign request_differ = rmw_valid_r && !rmw_scrub_r &&
      (rmw_addr_r != copy_addr_r || rmw_wstrb_r != copy_wstrb_r);

  // A write whose request differs from the copy is dropped. A write-back
  // whose two decoders disagree is dropped as well, because the word in the
  // array is still correctable and a marked word would lose it.
  assign request_drop = request_differ || (i_cancel && !rmw_scrub_r);
  assign write_drop = request_drop || (rmw_scrub_r && paths_differ);

  // Any write to the scrubbed word cancels the write-back, the replay included
  assign cancel = rmw_cancel_r || (i_op_valid && i_op_write && same_word) ||
      (i_direct_valid && i_direct_row == rmw_addr_r[TCM_HALF_BIT-1:2]);

  // A dropped word is not forwarded, and the next access reads the array
  assign forward = same_word && !write_drop;

  assign pend_write_nxt = rmw_valid_r && !write_drop && (!rmw_scrub_r || (old_single && !cancel));
  assign o_ce = rmw_valid_r && old_single && !rmw_repair_r;
  assign o_ue = rmw_valid_r && old_double && (rmw_scrub_r || partial) && !request_drop;
  assign o_differ = rmw_valid_r && paths_differ && !request_drop;
  assign o_req_differ = request_differ;
  assign o_writeback = (rmw_valid_r && rmw_scrub_r) || (pend_write_r && pend_scrub_r);

  // --------------------------------------------------------------------------
  // Control state
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_valid_r    <= 1'b0;
      read_forward_r <= 1'b0;
      pend_write_r   <= 1'b0;
    end else begin
      rmw_valid_r    <= rmw_op;
      read_forward_r <= i_op_valid && !i_op_write && !i_op_scrub && forward;
      pend_write_r   <= pend_write_nxt;
    end
  end

  // --------------------------------------------------------------------------
  // Datapath
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (rmw_op) begin
      rmw_scrub_r   <= i_op_scrub;
      rmw_repair_r  <= i_op_repair;
      rmw_addr_r    <= i_op_addr;
      rmw_wdata_r   <= i_op_wdata;
      rmw_wstrb_r   <= i_op_scrub ? '0 : i_op_wstrb;
      rmw_forward_r <= forward;
      rmw_cancel_r  <= i_op_scrub && forward && !rmw_scrub_r;
      copy_addr_r   <= i_op_scrub ? i_op_addr : i_copy_addr;
      copy_wdata_r  <= i_copy_wdata;
      copy_wstrb_r  <= i_op_scrub ? '0 : i_copy_wstrb;
    end
    if (rmw_valid_r) begin
      pend_row_r   <= rmw_addr_r[TCM_HALF_BIT-1:2];
      pend_data_r  <= merged;
      pend_check_r <= new_check;
      pend_scrub_r <= rmw_scrub_r;
    end
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Write slots are reserved, so nothing else may use the array then
  a_op_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !pend_write_r);

  a_direct_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_direct_valid |-> !pend_write_r && !i_op_valid);

  a_op_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !(i_op_write && i_op_scrub));

  a_pend_follows_rmw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_write_r |-> $past(rmw_valid_r));

  a_repair_is_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid && i_op_repair |-> i_op_scrub);

  a_no_write_on_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cancel && rmw_valid_r && !rmw_scrub_r |=> !pend_write_r);

  a_no_write_on_request_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_differ |=> !pend_write_r);

  a_no_writeback_on_paths_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rmw_valid_r && rmw_scrub_r && paths_differ |=> !pend_write_r);

  a_writeback_cancelled_by_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rmw_valid_r && rmw_scrub_r && i_direct_valid &&
      i_direct_row == rmw_addr_r[TCM_HALF_BIT-1:2] |=> !pend_write_r);
`endif

endmodule

// ============================================================================
// hwd_tcm.sv  TCM controller with SECDED and undo log
// ============================================================================

module hwd_tcm
  import hwd_pkg::*;
#(
    parameter int CORES = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Core ports
    input  tcm_req_t                    i_req        [NUM_CORES],
    output logic                        o_ready      [NUM_CORES],
    output tcm_code_t                   o_code       [NUM_CORES],
    // Check copy of the request in lock mode
    input  tcm_req_t                    i_copy,
    // Mode
    input  logic                        i_split,
    input  logic      [     SKEW_W-1:0] i_skew,
    input  logic                        i_half_swap,
    input  logic                        i_wr_block,
    // Epoch control
    input  logic                        i_commit,
    input  logic                        i_replay,
    output logic                        o_replay_done,
    input  logic      [ UNDO_PTR_W-1:0] i_undo_hw,
    output logic                        o_undo_hw,
    output logic      [ UNDO_PTR_W-1:0] o_undo_count,
    // Scrubber
    input  logic                        i_scrub_en,
    // Comparator alarms as the fault unit sees them
    input  tr_t                         i_alarm      [        2],
    // Self-test of the check-bit compare
    input  logic                        i_check_test,
    input  logic      [ECC_CHECK_W-1:0] i_check_a,
    input  logic      [ECC_CHECK_W-1:0] i_check_b,
    output logic      [  TCM_BANKS-1:0] o_check_diff,
    // Faults
    output tr_t                         o_src_ce,
    output tr_t                         o_src_ue,
    output tr_t                         o_src_undo,
    output tr_t                         o_src_req
);

  localparam int BANK_W = $clog2(TCM_BANKS);
  localparam int HALF_BANKS = TCM_BANKS / 2;
  localparam int SCRUB_FLIGHT = 2;

  // --------------------------------------------------------------------------
  // Address folding
  // --------------------------------------------------------------------------
  // Check bits are stored for the physical word address. A core addresses
  // its half through i_split and i_half_swap, so a read returns the check
  // bits adjusted by the half-bit column to match the address the core used.
  logic [ECC_CHECK_W-1:0] half_column;

  hwd_secded_enc #(
      .ADDR_W(TCM_ADDR_W)
  ) u_half_column (
      .i_data ('0),
      .i_addr (TCM_ADDR_W'(1) << TCM_HALF_BIT),
      .o_check(half_column)
  );

  // --------------------------------------------------------------------------
  // Initialization and replay
  // --------------------------------------------------------------------------
  // Every word is written with zero data and valid check bits after reset,
  // so the scrubber and the cores never see an uninitialized word.
  logic                       init_r;
  logic [TCM_BANK_ADDR_W-1:0] init_row_r;
  logic                       undo_init;
  logic                       undo_hold;
  logic                       replay_busy;
  logic                       replay_valid;
  logic [     TCM_ADDR_W-1:0] replay_addr;
  logic [     ECC_CODE_W-1:0] replay_code;
  logic                       blocked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r     <= 1'b1;
      init_row_r <= '0;
    end else if (init_r) begin
      init_row_r <= init_row_r + 1'b1;
      if (&init_row_r) init_r <= 1'b0;
    end
  end

  assign blocked = init_r || undo_init || replay_busy;

  // --------------------------------------------------------------------------
  // Core requests
  // --------------------------------------------------------------------------
  // Forcing points of the fault campaign. Everything after this point sees
  // core 0's request through these nets.
  tcm_req_t                  request    [NUM_CORES];
  logic                      lead_we;
  logic     [TCM_ADDR_W-1:0] lead_addr;
  logic     [TCM_STRB_W-1:0] lead_wstrb;

  assign lead_we    = i_req[0].we;
  assign lead_addr  = i_req[0].addr;
  assign lead_wstrb = i_req[0].wstrb;

  always_comb begin
    request          = i_req;
    request[0].we    = lead_we;
    request[0].addr  = lead_addr;
    request[0].wstrb = lead_wstrb;
  end

  // --------------------------------------------------------------------------
  // Port decode
  // --------------------------------------------------------------------------
  logic [ TCM_BANKS-1:0] bank_busy;
  logic [ TCM_BANKS-1:0] bank_merging;
  logic [TCM_ADDR_W-1:0] port_addr    [NUM_CORES];
  logic [    BANK_W-1:0] port_bank    [NUM_CORES];
  logic                  port_accept  [NUM_CORES];
  logic                  port_delta   [NUM_CORES];
  logic                  slot_free    [NUM_CORES];
  logic                  queued_hit;
  logic                  queue_block;
  logic [    SKEW_W-1:0] skew;

  // Split mode runs without skew. With three cores the check copy is the
  // registered second majority, one cycle behind the first, so lock-mode
  // requests take the path of skew 1 here while the cores run at skew 0.
  if (CORES == 3) begin : g_copy_lag
    assign skew = i_split ? '0 : SKEW_W'(1);
  end else begin : g_copy_skew
    assign skew = i_split ? '0 : i_skew;
  end

  for (genvar port = 0; port < NUM_CORES; port++) begin : g_port
    localparam logic PORT_ID = port[0];

    logic half;
    logic enabled;
    logic write_ok;
    logic read_ok;

    assign half = i_split ? PORT_ID : request[port].addr[TCM_HALF_BIT] ^ i_half_swap;
    assign enabled = PORT_ID == 1'b0 || i_split;
    assign write_ok = !i_wr_block && !(undo_hold && !i_split) && slot_free[port];
    assign read_ok = !bank_busy[port_bank[port]] && !(PORT_ID == 1'b0 && queue_block);
    assign port_addr[port] = {half, request[port].addr[TCM_HALF_BIT-1:0]};
    assign port_bank[port] = {half, request[port].addr[1:0]};
    assign port_delta[port] = half ^ request[port].addr[TCM_HALF_BIT];
    assign o_ready[port] = enabled && !blocked && (request[port].we ? write_ok : read_ok);
    assign port_accept[port] = request[port].req && o_ready[port];
  end

  // --------------------------------------------------------------------------
  // Write queue
  // --------------------------------------------------------------------------
  // A lock-mode write is issued to its bank S cycles after it is taken, in
  // the cycle in which core 1 presents its copy. The data bits come from
  // core 0's request and the check bits from core 1's copy.
  logic                  queue_valid_r[MAX_SKEW];
  logic [TCM_ADDR_W-1:0] queue_addr_r [MAX_SKEW];
  logic [TCM_DATA_W-1:0] queue_wdata_r[MAX_SKEW];
  logic [TCM_STRB_W-1:0] queue_wstrb_r[MAX_SKEW];
  logic                  take_write;
  logic                  queue_issue;
  logic                  issue_valid;
  logic [TCM_ADDR_W-1:0] issue_addr;
  logic [TCM_DATA_W-1:0] issue_word;
  logic [TCM_STRB_W-1:0] issue_wstrb;
  logic [    BANK_W-1:0] issue_bank;
  logic [      SKEW_W:0] queue_count;

  assign take_write = port_accept[0] && request[0].we;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < MAX_SKEW; stage++) queue_valid_r[stage] <= 1'b0;
    end else begin
      queue_valid_r[0] <= take_write && skew != '0;
      for (int stage = 1; stage < MAX_SKEW; stage++) begin
        queue_valid_r[stage] <= queue_valid_r[stage-1] && int'(skew) > stage;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_write) begin
      queue_addr_r[0]  <= port_addr[0];
      queue_wdata_r[0] <= request[0].wdata;
      queue_wstrb_r[0] <= request[0].wstrb;
    end
    for (int stage = 1; stage < MAX_SKEW; stage++) begin
      if (queue_valid_r[stage-1]) begin
        queue_addr_r[stage]  <= queue_addr_r[stage-1];
        queue_wdata_r[stage] <= queue_wdata_r[stage-1];
        queue_wstrb_r[stage] <= queue_wstrb_r[stage-1];
      end
    end
  end

  always_comb begin
    queue_issue = 1'b0;
    for (int stage = 0; stage < MAX_SKEW; stage++) begin
      if (int'(skew) == stage + 1) queue_issue = queue_valid_r[stage];
    end
  end

  always_comb begin
    issue_valid = take_write;
    issue_addr  = port_addr[0];
    issue_word  = request[0].wdata;
    issue_wstrb = request[0].wstrb;
    for (int stage = 0; stage < MAX_SKEW; stage++) begin
      if (int'(skew) == stage + 1) begin
        issue_valid = queue_issue;
        issue_addr  = queue_addr_r[stage];
        issue_word  = queue_wdata_r[stage];
        issue_wstrb = queue_wstrb_r[stage];
      end
    end
  end

  assign issue_bank  = {issue_addr[TCM_HALF_BIT], issue_addr[1:0]};

  // A read waits while a queued write issues to its bank or while its word
  // is queued, because a queued write has no check bits yet
  assign queue_block = (queue_issue && issue_bank == port_bank[0]) || queued_hit;

  always_comb begin
    queued_hit  = 1'b0;
    queue_count = '0;
    for (int stage = 0; stage < MAX_SKEW; stage++) begin
      if (queue_valid_r[stage] && queue_addr_r[stage] == port_addr[0]) queued_hit = 1'b1;
      if (queue_valid_r[stage]) queue_count = queue_count + 1'b1;
    end
  end

  // The issue slot S cycles ahead must not meet another write slot. Scrubs
  // give way to queued writes, so only writes and merges are checked here.
  assign slot_free[0] = skew == 2'd0 ? !bank_busy[port_bank[0]] :
      skew == 2'd1 ? !bank_merging[port_bank[0]] :
      !(queue_valid_r[1] && {queue_addr_r[1][TCM_HALF_BIT], queue_addr_r[1][1:0]} == port_bank[0]);
  assign slot_free[1] = !bank_busy[port_bank[1]];

  // --------------------------------------------------------------------------
  // Check path source
  // --------------------------------------------------------------------------
  // In lock mode the check bits of port 0's writes come from core 1's copy.
  // In split mode there is no copy, and each port's request is registered a
  // second time for its check bits.
  logic [TCM_ADDR_W-1:0] check_addr [NUM_CORES];
  logic [TCM_DATA_W-1:0] check_wdata[NUM_CORES];
  logic [TCM_STRB_W-1:0] check_wstrb[NUM_CORES];
  logic                  check_half;

  assign check_half = i_copy.addr[TCM_HALF_BIT] ^ i_half_swap;

  always_comb begin
    for (int port = 0; port < NUM_CORES; port++) begin
      check_addr[port]  = port_addr[port];
      check_wdata[port] = request[port].wdata;
      check_wstrb[port] = request[port].wstrb;
    end
    if (!i_split) begin
      check_addr[0]  = {check_half, i_copy.addr[TCM_HALF_BIT-1:0]};
      check_wdata[0] = i_copy.wdata;
      check_wstrb[0] = i_copy.wstrb;
    end
  end

  // --------------------------------------------------------------------------
  // Request check
  // --------------------------------------------------------------------------
  // Core 1 takes its copy of a request S cycles after core 0, on the same
  // ready delayed by the skew line, so a lock-mode write issues in the cycle
  // in which core 1 hands over its copy. The write enables are compared here
  // one cycle later, and the address and strobes in the bank.
  logic accept_r[MAX_SKEW];
  logic copy_take;
  logic copy_write;
  logic lead_write_r;
  logic copy_write_r;
  logic enable_differ;
  logic write_cancel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < MAX_SKEW; stage++) accept_r[stage] <= 1'b0;
      lead_write_r <= 1'b0;
      copy_write_r <= 1'b0;
    end else begin
      accept_r[0] <= port_accept[0];
      for (int stage = 1; stage < MAX_SKEW; stage++) accept_r[stage] <= accept_r[stage-1];
      lead_write_r <= issue_valid && !i_split;
      copy_write_r <= copy_write;
    end
  end

  always_comb begin
    copy_take = port_accept[0];
    for (int stage = 0; stage < MAX_SKEW; stage++) begin
      if (int'(skew) == stage + 1) copy_take = accept_r[stage];
    end
  end

  assign copy_write    = !i_split && copy_take && i_copy.req && i_copy.we;
  assign enable_differ = lead_write_r != copy_write_r;
  assign write_cancel  = lead_write_r && !copy_write_r;

  // Read compare
  // With three cores an accepted read is compared with the second majority
  // in the next cycle, when the channel returns its data. Each core decodes
  // with its own address, so the two cores' copies need no such compare.
  logic read_differ;

  if (CORES == 3) begin : g_read_compare
    logic                  lead_read_r;
    logic [TCM_ADDR_W-1:0] lead_read_addr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lead_read_r <= 1'b0;
      end else begin
        lead_read_r <= !i_split && port_accept[0] && !request[0].we;
      end
    end

    always_ff @(posedge i_clk) begin
      if (port_accept[0]) begin
        lead_read_addr_r <= request[0].addr;
      end
    end

    assign read_differ = lead_read_r && !(i_copy.req && !i_copy.we && i_copy.addr == lead_read_addr_r);
  end else begin : g_read_pair
    assign read_differ = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Read check
  // --------------------------------------------------------------------------
  // Every core read is decoded here a second time, beside the cores' own
  // decoders, only to find words that need a write-back.
  logic                  read_valid_r   [NUM_CORES];
  logic [    BANK_W-1:0] read_bank_r    [NUM_CORES];
  logic                  read_delta_r   [NUM_CORES];
  logic [TCM_ADDR_W-1:0] read_addr_r    [NUM_CORES];
  logic                  read_fix_r     [NUM_CORES];
  logic [TCM_ADDR_W-1:0] read_fix_addr_r[NUM_CORES];
  logic [ECC_CODE_W-1:0] bank_code      [TCM_BANKS];

  for (genvar port = 0; port < NUM_CORES; port++) begin : g_read_check
    logic [ECC_CODE_W-1:0] code;
    logic [TCM_DATA_W-1:0] data;
    logic                  single;
    logic                  double;

    assign code = bank_code[read_bank_r[port]];

    hwd_secded_dec #(
        .ADDR_W(TCM_ADDR_W)
    ) u_dec (
        .i_data  (code[TCM_DATA_W-1:0]),
        .i_check (code[ECC_CODE_W-1:TCM_DATA_W]),
        .i_addr  (read_addr_r[port]),
        .o_data  (data),
        .o_single(single),
        .o_double(double)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) read_fix_r[port] <= 1'b0;
      else read_fix_r[port] <= read_valid_r[port] && single;
    end

    always_ff @(posedge i_clk) begin
      if (read_valid_r[port]) read_fix_addr_r[port] <= read_addr_r[port];
    end

  end

  // --------------------------------------------------------------------------
  // Write-back queue
  // --------------------------------------------------------------------------
  // A corrected core read leaves only the word address here. The scrubber
  // reads the word again before its own idle-bank walk and writes it back
  // through the merge stage, so the queue never holds data. Any write to a
  // queued word drops the entry, and a full queue drops the new address,
  // which the walk finds later.
  localparam int REPAIR_SLOTS = 2;
  localparam int REPAIR_ALL = REPAIR_SLOTS * NUM_CORES;

  logic                  repair_valid_r [REPAIR_ALL];
  logic [TCM_ADDR_W-1:0] repair_addr_r  [REPAIR_ALL];
  logic                  repair_pending;
  logic [TCM_ADDR_W-1:0] repair_addr;
  logic [REPAIR_ALL-1:0] repair_pick;
  logic [REPAIR_ALL-1:0] repair_hit;
  logic [REPAIR_ALL-1:0] repair_load;
  logic                  repair_taken;

  // Writes that reach the array in this cycle or later
  function automatic logic written(input logic [TCM_ADDR_W-1:0] addr);
    return (issue_valid && issue_addr == addr) ||
        (port_accept[1] && request[1].we && port_addr[1] == addr) ||
        (replay_valid && replay_addr == addr);
  endfunction

  always_comb begin
    repair_pending = 1'b0;
    repair_addr    = repair_addr_r[0];
    repair_pick    = '0;
    for (int slot = REPAIR_ALL - 1; slot >= 0; slot--) begin
      if (repair_valid_r[slot]) begin
        repair_pending = 1'b1;
        repair_addr    = repair_addr_r[slot];
        repair_pick    = '0;
        repair_pick[slot] = 1'b1;
      end
    end
  end

  // Each port fills its own slots, the first free one, once per word
  always_comb begin
    repair_hit  = '0;
    repair_load = '0;
    for (int port = 0; port < NUM_CORES; port++) begin
      logic known;
      logic placed;
      known  = 1'b0;
      placed = 1'b0;
      for (int slot = 0; slot < REPAIR_ALL; slot++) begin
        if (repair_valid_r[slot] && repair_addr_r[slot] == read_fix_addr_r[port]) known = 1'b1;
      end
      for (int slot = port * REPAIR_SLOTS; slot < (port + 1) * REPAIR_SLOTS; slot++) begin
        if (!repair_valid_r[slot] && !placed) begin
          repair_load[slot] = read_fix_r[port] && !known && !written(read_fix_addr_r[port]);
          placed = 1'b1;
        end
      end
    end
    for (int slot = 0; slot < REPAIR_ALL; slot++) begin
      repair_hit[slot] = repair_valid_r[slot] && written(repair_addr_r[slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init_r) begin
      for (int slot = 0; slot < REPAIR_ALL; slot++) repair_valid_r[slot] <= 1'b0;
    end else begin
      for (int slot = 0; slot < REPAIR_ALL; slot++) begin
        if (repair_load[slot]) repair_valid_r[slot] <= 1'b1;
        else if (repair_hit[slot] || (repair_taken && repair_pick[slot]))
          repair_valid_r[slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < REPAIR_ALL; slot++) begin
      if (repair_load[slot]) repair_addr_r[slot] <= read_fix_addr_r[slot/REPAIR_SLOTS];
    end
  end

  // --------------------------------------------------------------------------
  // Scrubber
  // --------------------------------------------------------------------------
  // A queued write-back goes ahead of the walk, and runs with the walk off.
  logic [TCM_ADDR_W-1:0] scrub_addr_r;
  logic [TCM_ADDR_W-1:0] scrub_addr;
  logic [    BANK_W-1:0] scrub_bank;
  logic [ TCM_BANKS-1:0] core_op;
  logic                  scrub_issue;
  logic                  issue_ahead;
  logic [    BANK_W-1:0] ahead_bank;

  // A write issued two cycles from now would meet the write-back
  always_comb begin
    issue_ahead = 1'b0;
    ahead_bank  = port_bank[0];
    if (skew == 2'd2) begin
      issue_ahead = take_write;
    end else if (skew == 2'd3) begin
      issue_ahead = queue_valid_r[0];
      ahead_bank  = {queue_addr_r[0][TCM_HALF_BIT], queue_addr_r[0][1:0]};
    end
  end

  assign scrub_addr = repair_pending ? repair_addr : scrub_addr_r;
  assign scrub_bank = {scrub_addr[TCM_HALF_BIT], scrub_addr[1:0]};
  assign scrub_issue = (i_scrub_en || repair_pending) && !blocked && !i_check_test &&
      !bank_busy[scrub_bank] &&
      !core_op[scrub_bank] && !(issue_ahead && ahead_bank == scrub_bank);
  assign repair_taken = scrub_issue && repair_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) scrub_addr_r <= '0;
    else if (scrub_issue && !repair_pending) scrub_addr_r <= scrub_addr_r + 1'b1;
  end

  // Scrub read, merge and write-back in flight
  logic [SCRUB_FLIGHT-1:0] scrub_flight_r;
  logic                    scrub_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) scrub_flight_r <= '0;
    else scrub_flight_r <= {scrub_flight_r[SCRUB_FLIGHT-2:0], scrub_issue};
  end


  // --------------------------------------------------------------------------
  // Check-bit compare self-test
  // --------------------------------------------------------------------------
  // The scrubber stops one cycle ahead of the pair, so that no scrub merges
  // while the pair replaces the check bits
  logic                   check_test_r;
  logic [ECC_CHECK_W-1:0] check_a_r;
  logic [ECC_CHECK_W-1:0] check_b_r;
  logic [  TCM_BANKS-1:0] check_differ;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_test_r <= 1'b0;
      o_check_diff <= '0;
    end else begin
      check_test_r <= i_check_test;
      o_check_diff <= check_differ;
    end
  end

  always_ff @(posedge i_clk) begin
    check_a_r <= i_check_a;
    check_b_r <= i_check_b;
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  logic [TCM_BANKS-1:0] bank_ce;
  logic [TCM_BANKS-1:0] bank_ue;
  logic [TCM_BANKS-1:0] bank_differ;
  logic [TCM_BANKS-1:0] bank_req_differ;
  logic [TCM_BANKS-1:0] bank_writeback;
  logic [ECC_CODE_W-1:0] bank_old_code[TCM_BANKS];
  logic writeback_busy;

  // A scrub or repair read whose write-back has not yet reached the array
  assign writeback_busy = |bank_writeback;

  // The replay waits for this, so that no write-back lands after a replay write
  assign scrub_idle = !scrub_issue && scrub_flight_r == '0 && !writeback_busy;

  // Forcing points of the fault campaign
  logic [TCM_DATA_W-1:0] issue_wdata;
  logic [TCM_DATA_W-1:0] copy_wdata;

  assign issue_wdata = issue_word;
  assign copy_wdata  = check_wdata[0];

  for (genvar bank = 0; bank < TCM_BANKS; bank++) begin : g_bank
    localparam logic [BANK_W-1:0] BANK_ID = bank[BANK_W-1:0];
    localparam int PORT = (bank / HALF_BANKS) % NUM_CORES;

    logic                       write_here;
    logic                       read_here;
    logic                       from_port;
    logic                       op_valid;
    logic                       op_scrub;
    logic [     TCM_DATA_W-1:0] op_wdata;
    logic [     TCM_STRB_W-1:0] op_wstrb;
    logic [     TCM_ADDR_W-1:0] op_addr;
    logic [     TCM_ADDR_W-1:0] op_copy_addr;
    logic [     TCM_DATA_W-1:0] op_copy_wdata;
    logic [     TCM_STRB_W-1:0] op_copy_wstrb;
    logic                       replay_here;
    logic [     TCM_ADDR_W-1:0] init_addr;
    logic [    ECC_CHECK_W-1:0] init_check;
    logic                       direct_valid;
    logic [TCM_BANK_ADDR_W-1:0] direct_row;
    logic [     TCM_DATA_W-1:0] direct_data;
    logic [    ECC_CHECK_W-1:0] direct_check;

    // Only port 0 runs in lock mode, and in split mode each port owns a half.
    // Port 0's writes arrive through the queue, which is empty in split mode.
    always_comb begin
      op_copy_addr  = check_addr[0];
      op_copy_wdata = copy_wdata;
      op_copy_wstrb = check_wstrb[0];
      if (i_split && PORT != 0) begin
        write_here    = port_accept[PORT] && request[PORT].we && port_bank[PORT] == BANK_ID;
        read_here     = port_accept[PORT] && !request[PORT].we && port_bank[PORT] == BANK_ID;
        op_wdata      = request[PORT].wdata;
        op_wstrb      = request[PORT].wstrb;
        op_addr       = port_addr[PORT];
        op_copy_addr  = check_addr[PORT];
        op_copy_wdata = check_wdata[PORT];
        op_copy_wstrb = check_wstrb[PORT];
      end else begin
        write_here = issue_valid && issue_bank == BANK_ID;
        read_here  = port_accept[0] && !request[0].we && port_bank[0] == BANK_ID;
        op_wdata   = issue_wdata;
        op_wstrb   = issue_wstrb;
        op_addr    = write_here ? issue_addr : port_addr[0];
      end
    end

    assign from_port = write_here || read_here;
    assign core_op[bank] = from_port;
    assign op_scrub = !from_port && scrub_issue && scrub_bank == BANK_ID;
    assign op_valid = from_port || op_scrub;

    assign init_addr = {BANK_ID[BANK_W-1], init_row_r, BANK_ID[1:0]};

    hwd_secded_enc #(
        .ADDR_W(TCM_ADDR_W)
    ) u_init_enc (
        .i_data ('0),
        .i_addr (init_addr),
        .o_check(init_check)
    );

    assign replay_here  = replay_valid && {replay_addr[TCM_HALF_BIT], replay_addr[1:0]} == BANK_ID;
    assign direct_valid = init_r || replay_here;
    assign direct_row   = init_r ? init_row_r : replay_addr[TCM_HALF_BIT-1:2];
    assign direct_data  = init_r ? '0 : replay_code[TCM_DATA_W-1:0];
    assign direct_check = init_r ? init_check : replay_code[ECC_CODE_W-1:TCM_DATA_W];

    hwd_tcm_bank u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_op_valid    (op_valid),
        .i_op_write    (write_here),
        .i_op_scrub    (op_scrub),
        .i_op_repair   (op_scrub && repair_pending),
        .i_op_addr     (op_scrub ? scrub_addr : op_addr),
        .i_op_wdata    (op_wdata),
        .i_op_wstrb    (op_wstrb),
        .i_copy_addr   (op_copy_addr),
        .i_copy_wdata  (op_copy_wdata),
        .i_copy_wstrb  (op_copy_wstrb),
        .i_cancel      (write_cancel),
        .i_direct_valid(direct_valid),
        .i_direct_row  (direct_row),
        .i_direct_data (direct_data),
        .i_direct_check(direct_check),
        .i_check_test  (check_test_r),
        .i_check_a     (check_a_r),
        .i_check_b     (check_b_r),
        .o_check_diff  (check_differ[bank]),
        .o_busy        (bank_busy[bank]),
        .o_merging     (bank_merging[bank]),
        .o_code        (bank_code[bank]),
        .o_old_code    (bank_old_code[bank]),
        .o_ce          (bank_ce[bank]),
        .o_ue          (bank_ue[bank]),
        .o_differ      (bank_differ[bank]),
        .o_req_differ  (bank_req_differ[bank]),
        .o_writeback   (bank_writeback[bank])
    );
  end

  // --------------------------------------------------------------------------
  // Read return
  // --------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_CORES; port++) begin : g_return
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) read_valid_r[port] <= 1'b0;
      else read_valid_r[port] <= port_accept[port] && !request[port].we;
    end

    always_ff @(posedge i_clk) begin
      if (port_accept[port]) begin
        read_bank_r[port]  <= port_bank[port];
        read_delta_r[port] <= port_delta[port];
        read_addr_r[port]  <= port_addr[port];
      end
    end

    assign o_code[port].valid = read_valid_r[port];
    assign o_code[port].code = bank_code[read_bank_r[port]] ^
        {{read_delta_r[port] ? half_column : '0}, {TCM_DATA_W{1'b0}}};
  end

  // --------------------------------------------------------------------------
  // Undo log
  // --------------------------------------------------------------------------
  logic              log_look;
  logic [BANK_W-1:0] log_bank_r;
  logic              undo_ce;
  logic              undo_ue;

  assign log_look = issue_valid && !i_split;

  always_ff @(posedge i_clk) begin
    if (log_look) log_bank_r <= issue_bank;
  end

  hwd_undo u_undo (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_look_valid  (log_look),
      .i_look_addr   (issue_addr),
      .i_old_code    (bank_old_code[log_bank_r]),
      .i_queued      (queue_count),
      .o_hold        (undo_hold),
      .i_commit      (i_commit),
      .i_replay      (i_replay),
      .o_replay_busy (replay_busy),
      .o_replay_done (o_replay_done),
      .i_scrub_idle  (scrub_idle),
      .o_replay_valid(replay_valid),
      .o_replay_addr (replay_addr),
      .o_replay_code (replay_code),
      .i_undo_hw     (i_undo_hw),
      .o_undo_hw     (o_undo_hw),
      .o_undo_count  (o_undo_count),
      .o_init_busy   (undo_init),
      .o_ce          (undo_ce),
      .o_ue          (undo_ue)
  );

  // --------------------------------------------------------------------------
  // Fault sources
  // --------------------------------------------------------------------------
  // A write whose paths disagree is reported only once the compare of its
  // issue cycle is known clean, CMP_LAT cycles after the issue. A transient
  // in core 1's copy also mismatches, and the recovery that the comparators
  // start undoes the write, so a second report would count the one
  // transient twice.
  localparam int VERDICT_DELAY = CMP_LAT - 1;

  logic ce_r;
  logic ue_r;
  logic req_r;
  logic differ_r[VERDICT_DELAY];
  logic request_r[VERDICT_DELAY];
  logic compare_clean;
  logic differ_report;
  logic request_report;

  assign compare_clean  = (i_alarm[0].t ^ i_alarm[0].f) && (i_alarm[1].t ^ i_alarm[1].f);
  assign differ_report  = differ_r[VERDICT_DELAY-1] && compare_clean;
  assign request_report = request_r[VERDICT_DELAY-1] && compare_clean;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_r  <= 1'b0;
      ue_r  <= 1'b0;
      req_r <= 1'b0;
      for (int stage = 0; stage < VERDICT_DELAY; stage++) begin
        differ_r[stage]  <= 1'b0;
        request_r[stage] <= 1'b0;
      end
    end else begin
      ce_r         <= |bank_ce || undo_ce || read_fix_r[0] || read_fix_r[1];
      ue_r         <= |bank_ue || differ_report;
      req_r        <= request_report;
      differ_r[0]  <= |bank_differ;
      request_r[0] <= |bank_req_differ || enable_differ || read_differ;
      for (int stage = 1; stage < VERDICT_DELAY; stage++) begin
        differ_r[stage]  <= differ_r[stage-1];
        request_r[stage] <= request_r[stage-1];
      end
    end
  end

  assign o_src_ce   = '{t: !ce_r, f: 1'b0};
  assign o_src_ue   = '{t: !ue_r, f: 1'b0};
  assign o_src_undo = '{t: !undo_ue, f: 1'b0};
  assign o_src_req  = '{t: !req_r, f: 1'b0};

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_code_valid_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_accept[0] && !request[0].we |=> o_code[0].valid);

  a_no_write_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_block && request[0].we |-> !o_ready[0]);

  a_port1_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_split |-> !o_ready[1]);

  a_replay_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay_valid |-> !port_accept[0] && !port_accept[1] && !issue_valid);

  a_replay_after_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_valid |-> scrub_idle);

  a_check_test_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_test_r |-> !issue_valid && !(|core_op) && !(|bank_merging));

  if (CORES == 3) begin : g_lag_check
    a_copy_lag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_split |-> skew == 2'd1);
  end

  a_queue_empty_in_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_split |-> queue_count == '0);

  a_skew_held_while_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count != '0 |-> $stable(i_skew));

  a_no_issue_in_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid |-> !bank_busy[issue_bank]);

  a_replay_clear_of_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_valid |-> !writeback_busy);

  a_differ_after_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |bank_differ |-> $past(
      |core_op || scrub_issue
  ));

  a_repair_slot_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      repair_valid_r[0] && repair_valid_r[1] |-> repair_addr_r[0] != repair_addr_r[1]);

  a_repair_after_ce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      repair_load != '0 |-> read_fix_r[0] || read_fix_r[1]);

  for (genvar port = 0; port < NUM_CORES; port++) begin : g_read_check_check
    a_read_check_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(g_read_check[port].single && g_read_check[port].double));

    a_read_check_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read_valid_r[port] && !g_read_check[port].single && !g_read_check[port].double
        |-> g_read_check[port].data == g_read_check[port].code[TCM_DATA_W-1:0]);
  end

  for (genvar slot = 0; slot < REPAIR_ALL; slot++) begin : g_repair_check
    a_repair_dropped_on_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        repair_hit[slot] |=> !repair_valid_r[slot]);
  end

  a_no_report_on_mismatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !compare_clean && !(|bank_ue) |=> !ue_r);

  // From S = 2 on, the scrubber gives way to a write that will issue in the
  // cycle of its write-back
  for (genvar bank = 0; bank < TCM_BANKS; bank++) begin : g_scrub_check
    localparam logic [BANK_W-1:0] BANK_ID = bank[BANK_W-1:0];

    a_scrub_clear_of_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        scrub_issue && skew[1] && scrub_bank == BANK_ID ##2 issue_valid |-> issue_bank != BANK_ID);
  end
`endif

endmodule

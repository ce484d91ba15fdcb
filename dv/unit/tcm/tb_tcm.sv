// ============================================================================
// tb_tcm.sv  TCM controller and checkpoint engine testbench
// ============================================================================

// Word of a macro tile inside a RAM wrapper, by generate names
// verilog_format: off
`define TCM_MACRO(bank, col) \
  dut.g_bank[bank].u_bank.u_ram.g_row[0].g_col[col].g_2048x39.u_macro.mem
`define LOG_MACRO(row, col) \
  dut.u_undo.u_log.g_row[row].g_col[col].g_256x32.u_macro.mem
`define CKPT_MACRO(buffer, col) \
  u_ckpt.g_buffer[buffer].u_ram.g_row[0].g_col[col].g_256x32.u_macro.mem
// verilog_format: on

module tb_tcm;
  import hwd_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int TCM_COL_W = 39;
  localparam int LOG_COL_W = 32;
  localparam int LOG_ROW_WORDS = 256;
  localparam int RESET_CYCLES = 4;
  localparam int INIT_CYCLES = TCM_BANK_WORDS + 8;
  localparam int FILTER_CLEAR_CYCLES = 300;
  localparam int TIMEOUT_CYCLES = 2_000_000;

  typedef logic [ECC_CODE_W-1:0] code_t;
  typedef logic [TCM_DATA_W-1:0] data_t;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  tcm_req_t                   req                             [NUM_CORES];
  logic                       ready                           [NUM_CORES];
  tcm_code_t                  code                            [NUM_CORES];
  logic                       split = 1'b0;
  logic      [    SKEW_W-1:0] skew = '0;
  tcm_req_t                   copy;
  logic                       half_swap = 1'b0;
  logic                       wr_block = 1'b0;
  logic                       commit = 1'b0;
  logic                       replay = 1'b0;
  logic                       replay_done;
  logic      [UNDO_PTR_W-1:0] undo_hw_mark = UNDO_PTR_W'(480);
  logic                       undo_hw;
  logic      [UNDO_PTR_W-1:0] undo_count;
  logic                       scrub_en = 1'b0;
  tr_t                        alarm                           [2];
  tr_t                        src_ce;
  tr_t                        src_ue;
  tr_t                        src_undo;
  tr_t                        src_req;

  always #5 clk = ~clk;

  hwd_tcm dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req        (req),
      .o_ready      (ready),
      .o_code       (code),
      .i_copy       (copy),
      .i_split      (split),
      .i_skew       (skew),
      .i_half_swap  (half_swap),
      .i_wr_block   (wr_block),
      .i_commit     (commit),
      .i_replay     (replay),
      .o_replay_done(replay_done),
      .i_undo_hw    (undo_hw_mark),
      .o_undo_hw    (undo_hw),
      .o_undo_count (undo_count),
      .i_scrub_en   (scrub_en),
      .i_alarm      (alarm),
      .o_src_ce     (src_ce),
      .o_src_ue     (src_ue),
      .o_src_undo   (src_undo),
      .o_src_req    (src_req)
  );

  logic                        cap_start = 1'b0;
  logic                        save_valid = 1'b0;
  fwd_save_t                   save = '0;
  logic                        cap_open;
  logic                        cap_done;
  logic                        ckpt_commit = 1'b0;
  logic                        ckpt_abort = 1'b0;
  logic                        rest_start = 1'b0;
  stream_t                     rest;
  logic                        rest_ready = 1'b0;
  logic                        rest_done;
  logic                        active;
  logic      [STATE_CNT_W-1:0] active_words;
  tr_t                         ckpt_ce;
  tr_t                         ckpt_ue;

  hwd_ckpt u_ckpt (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cap_start   (cap_start),
      .i_save_valid  (save_valid),
      .i_save        (save),
      .o_cap_open    (cap_open),
      .o_cap_done    (cap_done),
      .i_commit      (ckpt_commit),
      .i_abort       (ckpt_abort),
      .i_rest_start  (rest_start),
      .o_rest        (rest),
      .i_rest_ready  (rest_ready),
      .o_rest_done   (rest_done),
      .o_active      (active),
      .o_active_words(active_words),
      .o_src_ce      (ckpt_ce),
      .o_src_ue      (ckpt_ue)
  );

  // Core 1 presents core 0's request S cycles later
  tcm_req_t history[MAX_SKEW];

  always @(posedge clk) begin
    history[0] <= req[0];
    for (int stage = 1; stage < MAX_SKEW; stage++) history[stage] <= history[stage-1];
  end

  logic [TCM_ADDR_W-1:0] copy_addr_flip = '0;

  // Transient in core 1's write data, applied only in the issue cycle of a
  // write to transient_addr, which the comparator model sees as a mismatch
  logic                  transient_armed = 1'b0;
  logic [TCM_ADDR_W-1:0] transient_addr = '0;
  data_t                 transient_flip = '0;
  logic                  transient_hit;

  assign transient_hit = transient_armed && dut.issue_valid && dut.issue_addr == transient_addr;

  always_comb begin
    copy       = skew == '0 ? req[0] : history[skew-1];
    copy.addr  = copy.addr ^ copy_addr_flip;
    copy.wdata = copy.wdata ^ (transient_hit ? transient_flip : '0);
  end

  // Comparator model: a mismatch compared in cycle t shows on both alarm
  // copies in cycle t + CMP_LAT
  logic mismatch_r[CMP_LAT];

  always @(posedge clk) begin
    mismatch_r[0] <= transient_hit;
    for (int stage = 1; stage < CMP_LAT; stage++) mismatch_r[stage] <= mismatch_r[stage-1];
  end

  always_comb begin
    alarm[0] = mismatch_r[CMP_LAT-1] === 1'b1 ? '{t: 1'b0, f: 1'b0} : TR_OK;
    alarm[1] = alarm[0];
  end

  // --------------------------------------------------------------------------
  // Checking
  // --------------------------------------------------------------------------
  string test_name;

  task automatic fail(input string message);
    $display("FAIL %s: %s at %0t", test_name, message, $time);
    $fatal(1, "FAIL");
  endtask

  // Fault pulses seen
  int ce_seen = 0;
  int ue_seen = 0;
  int undo_seen = 0;
  int req_seen = 0;
  int ckpt_ce_seen = 0;
  int ckpt_ue_seen = 0;

  int cycle_count = 0;
  int ue_cycle = -1;

  always @(posedge clk) begin
    cycle_count++;
    if (rst_n) begin
      if (src_ce != TR_OK) ce_seen++;
      if (src_ue != TR_OK) ue_seen++;
      if (src_ue != TR_OK) ue_cycle = cycle_count;
      if (src_undo != TR_OK) undo_seen++;
      if (src_req != TR_OK) req_seen++;
      if (ckpt_ce != TR_OK) ckpt_ce_seen++;
      if (ckpt_ue != TR_OK) ckpt_ue_seen++;
    end
  end

  // --------------------------------------------------------------------------
  // Reference SECDED
  // --------------------------------------------------------------------------
  // Columns as the datasheet gives them: data bits take the weight-3 values
  // in ascending order and then 8'h1f rotated left by 0..7; address bits take
  // the other weight-5 values in ascending order.
  logic [ECC_CHECK_W-1:0] data_column              [TCM_DATA_W];
  logic [ECC_CHECK_W-1:0] addr_column              [TCM_ADDR_W];

  // Loop bounds held in variables, so the reference loops are not unrolled
  // at every call site
  int                     data_bits = TCM_DATA_W;
  int                     addr_bits = TCM_ADDR_W;
  int                     strobe_bits = TCM_STRB_W;
  int                     ports = NUM_CORES;

  function automatic int ones(input logic [7:0] value);
    int count = 0;
    for (int index = 0; index < 8; index++) count += value[index] ? 1 : 0;
    return count;
  endfunction

  function automatic logic [7:0] rotate_left(input logic [7:0] value, input int shift);
    logic [15:0] twice;
    twice = {value, value} << shift;
    return twice[15:8];
  endfunction

  function automatic logic is_data_five(input logic [7:0] value);
    for (int shift = 0; shift < 8; shift++) if (value == rotate_left(8'h1f, shift)) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    automatic int data_index = 0;
    automatic int addr_index = 0;
    for (int value = 0; value < 256; value++) begin
      if (ones(8'(value)) == 3) begin
        data_column[data_index] = 8'(value);
        data_index++;
      end
    end
    for (int shift = 0; shift < 8; shift++) data_column[56+shift] = rotate_left(8'h1f, shift);
    for (int value = 0; value < 256; value++) begin
      if (ones(8'(value)) == 5 && !is_data_five(8'(value)) && addr_index < TCM_ADDR_W) begin
        addr_column[addr_index] = 8'(value);
        addr_index++;
      end
    end
  end

  function automatic logic [7:0] ref_check(input data_t data, input logic [TCM_ADDR_W-1:0] addr);
    logic [7:0] check = '0;
    int         index = 0;
    while (index < data_bits) begin
      if (data[index]) check ^= data_column[index];
      index++;
    end
    index = 0;
    while (index < addr_bits) begin
      if (addr[index]) check ^= addr_column[index];
      index++;
    end
    return check;
  endfunction

  // 0 clean, 1 corrected, 2 uncorrectable
  function automatic int ref_decode(input code_t word, input logic [TCM_ADDR_W-1:0] addr,
                                    output data_t data);
    logic [7:0] syndrome;
    int         index;
    data     = word[TCM_DATA_W-1:0];
    syndrome = ref_check(data, addr) ^ word[ECC_CODE_W-1:TCM_DATA_W];
    if (syndrome == '0) return 0;
    if (ones(syndrome) == 1) return 1;
    index = 0;
    while (index < data_bits) begin
      if (syndrome == data_column[index]) begin
        data[index] = !data[index];
        return 1;
      end
      index++;
    end
    return 2;
  endfunction

  function automatic code_t ref_code(input data_t data, input logic [TCM_ADDR_W-1:0] addr);
    return {ref_check(data, addr), data};
  endfunction

  // --------------------------------------------------------------------------
  // Reference memory
  // --------------------------------------------------------------------------
  data_t model[TCM_WORDS];

  function automatic logic [TCM_ADDR_W-1:0] physical(input int port,
                                                     input logic [TCM_ADDR_W-1:0] addr);
    logic half;
    half = split ? 1'(port) : addr[TCM_HALF_BIT] ^ half_swap;
    return {half, addr[TCM_HALF_BIT-1:0]};
  endfunction

  function automatic data_t merge(input data_t old, input data_t wdata,
                                  input logic [TCM_STRB_W-1:0] wstrb);
    data_t result = old;
    for (int index = 0; index < strobe_bits; index++) begin
      if (wstrb[index]) result[index*8+:8] = wdata[index*8+:8];
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Array access
  // --------------------------------------------------------------------------
  function automatic int bank_of(input logic [TCM_ADDR_W-1:0] phys);
    return int'({phys[TCM_HALF_BIT], phys[1:0]});
  endfunction

  task automatic peek(input logic [TCM_ADDR_W-1:0] phys, output code_t word);
    logic [TCM_BANK_ADDR_W-1:0] row;
    logic [    2*TCM_COL_W-1:0] wide;
    row = phys[TCM_HALF_BIT-1:2];
    case (bank_of(
        phys
    ))
      0: wide = {`TCM_MACRO(0, 1) [row], `TCM_MACRO(0, 0) [row]};
      1: wide = {`TCM_MACRO(1, 1) [row], `TCM_MACRO(1, 0) [row]};
      2: wide = {`TCM_MACRO(2, 1) [row], `TCM_MACRO(2, 0) [row]};
      3: wide = {`TCM_MACRO(3, 1) [row], `TCM_MACRO(3, 0) [row]};
      4: wide = {`TCM_MACRO(4, 1) [row], `TCM_MACRO(4, 0) [row]};
      5: wide = {`TCM_MACRO(5, 1) [row], `TCM_MACRO(5, 0) [row]};
      6: wide = {`TCM_MACRO(6, 1) [row], `TCM_MACRO(6, 0) [row]};
      default: wide = {`TCM_MACRO(7, 1) [row], `TCM_MACRO(7, 0) [row]};
    endcase
    word = wide[ECC_CODE_W-1:0];
  endtask

  task automatic poke(input logic [TCM_ADDR_W-1:0] phys, input code_t word);
    logic [TCM_BANK_ADDR_W-1:0] row;
    logic [    2*TCM_COL_W-1:0] wide;
    row  = phys[TCM_HALF_BIT-1:2];
    wide = {{(2 * TCM_COL_W - ECC_CODE_W) {1'b0}}, word};
    case (bank_of(
        phys
    ))
      0: {`TCM_MACRO(0, 1) [row], `TCM_MACRO(0, 0) [row]} = wide;
      1: {`TCM_MACRO(1, 1) [row], `TCM_MACRO(1, 0) [row]} = wide;
      2: {`TCM_MACRO(2, 1) [row], `TCM_MACRO(2, 0) [row]} = wide;
      3: {`TCM_MACRO(3, 1) [row], `TCM_MACRO(3, 0) [row]} = wide;
      4: {`TCM_MACRO(4, 1) [row], `TCM_MACRO(4, 0) [row]} = wide;
      5: {`TCM_MACRO(5, 1) [row], `TCM_MACRO(5, 0) [row]} = wide;
      6: {`TCM_MACRO(6, 1) [row], `TCM_MACRO(6, 0) [row]} = wide;
      default: {`TCM_MACRO(7, 1) [row], `TCM_MACRO(7, 0) [row]} = wide;
    endcase
  endtask

  task automatic flip_bits(input logic [TCM_ADDR_W-1:0] phys, input int first, input int second);
    code_t word;
    peek(phys, word);
    word[first] = !word[first];
    if (second >= 0) word[second] = !word[second];
    poke(phys, word);
  endtask

  // Undo log entry: word address above the stored code word
  task automatic flip_log_bits(input int index, input int first, input int second);
    logic [3*LOG_COL_W-1:0] wide;
    int                     row;
    int                     entry;
    row   = index / LOG_ROW_WORDS;
    entry = index % LOG_ROW_WORDS;
    if (row == 0)
      wide = {`LOG_MACRO(0, 2) [entry], `LOG_MACRO(0, 1) [entry], `LOG_MACRO(0, 0) [entry]};
    else wide = {`LOG_MACRO(1, 2) [entry], `LOG_MACRO(1, 1) [entry], `LOG_MACRO(1, 0) [entry]};
    wide[first] = !wide[first];
    if (second >= 0) wide[second] = !wide[second];
    if (row == 0)
      {`LOG_MACRO(0, 2) [entry], `LOG_MACRO(0, 1) [entry], `LOG_MACRO(0, 0) [entry]} = wide;
    else {`LOG_MACRO(1, 2) [entry], `LOG_MACRO(1, 1) [entry], `LOG_MACRO(1, 0) [entry]} = wide;
  endtask

  task automatic flip_ckpt_bits(input int buffer, input int index, input int first,
                                input int second);
    logic [3*LOG_COL_W-1:0] wide;
    if (buffer == 0)
      wide = {`CKPT_MACRO(0, 2) [index], `CKPT_MACRO(0, 1) [index], `CKPT_MACRO(0, 0) [index]};
    else wide = {`CKPT_MACRO(1, 2) [index], `CKPT_MACRO(1, 1) [index], `CKPT_MACRO(1, 0) [index]};
    wide[first] = !wide[first];
    if (second >= 0) wide[second] = !wide[second];
    if (buffer == 0)
      {`CKPT_MACRO(0, 2) [index], `CKPT_MACRO(0, 1) [index], `CKPT_MACRO(0, 0) [index]} = wide;
    else {`CKPT_MACRO(1, 2) [index], `CKPT_MACRO(1, 1) [index], `CKPT_MACRO(1, 0) [index]} = wide;
  endtask

  // Whole array against the reference memory, every word clean
  task automatic check_image(input string what);
    code_t word;
    data_t data;
    for (int phys = 0; phys < TCM_WORDS; phys++) begin
      peek(TCM_ADDR_W'(phys), word);
      if (ref_decode(word, TCM_ADDR_W'(phys), data) != 0 || data != model[phys]) begin
        fail($sformatf("%s: word %0h holds %h, expected %h", what, phys, word, model[phys]));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Port monitor
  // --------------------------------------------------------------------------
  // Requests change after the falling edge. The monitor samples them at the
  // rising edge, updates the reference memory for every write taken, and
  // checks each read's code word at the next rising edge.
  logic  expect_valid       [NUM_CORES];
  code_t expect_code        [NUM_CORES];
  logic  taken_r            [NUM_CORES];
  logic  check_reads = 1'b1;
  logic  check_valid = 1'b1;
  int    reads_checked = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < ports; port++) begin
        logic [TCM_ADDR_W-1:0] phys;
        if (check_valid && code[port].valid !== expect_valid[port]) begin
          fail($sformatf(
               "port %0d code valid %b, expected %b", port, code[port].valid, expect_valid[port]));
        end
        if (expect_valid[port] && check_reads) begin
          if (code[port].code !== expect_code[port]) begin
            fail($sformatf("port %0d code %h, expected %h", port, code[port].code, expect_code[port]
                 ));
          end
          reads_checked++;
        end
        if (req[port].req && req[port].we && wr_block && ready[port]) begin
          fail("write ready while blocked");
        end
        if (port == 1 && !split && ready[port]) fail("port 1 ready in lock mode");
        taken_r[port]      = req[port].req && ready[port];
        expect_valid[port] = taken_r[port] && !req[port].we;
        phys               = physical(port, req[port].addr);
        if (taken_r[port] && req[port].we) begin
          model[phys] = merge(model[phys], req[port].wdata, req[port].wstrb);
        end
        expect_code[port] = ref_code(model[phys], req[port].addr);
      end
    end else begin
      for (int port = 0; port < NUM_CORES; port++) begin
        expect_valid[port] = 1'b0;
        taken_r[port]      = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Port driver
  // --------------------------------------------------------------------------
  task automatic clear_requests();
    for (int port = 0; port < NUM_CORES; port++) req[port] = '0;
  endtask

  // One cycle with the requests as they stand
  task automatic step(output logic taken[NUM_CORES]);
    @(negedge clk);
    taken = taken_r;
  endtask

  task automatic idle(input int cycles);
    clear_requests();
    repeat (cycles) @(negedge clk);
  endtask

  // Blocking access on one port
  task automatic transfer(input int port, input logic we, input logic [TCM_ADDR_W-1:0] addr,
                          input data_t wdata, input logic [TCM_STRB_W-1:0] wstrb);
    logic taken[NUM_CORES];
    int tries = 0;
    clear_requests();
    req[port] = '{req: 1'b1, we: we, addr: addr, wdata: wdata, wstrb: wstrb};
    do begin
      step(taken);
      tries++;
      if (tries > 1000) fail("transfer never taken");
    end while (!taken[port]);
    clear_requests();
  endtask

  task automatic write_word(input int port, input logic [TCM_ADDR_W-1:0] addr, input data_t data);
    transfer(port, 1'b1, addr, data, '1);
  endtask

  task automatic read_word(input int port, input logic [TCM_ADDR_W-1:0] addr);
    transfer(port, 1'b0, addr, '0, '0);
    idle(1);
  endtask

  // Read through port 0 and decode with the reference decoder
  task automatic read_decoded(input logic [TCM_ADDR_W-1:0] addr, output int status,
                              output data_t data);
    logic taken[NUM_CORES];
    check_reads = 1'b0;
    clear_requests();
    req[0] = '{req: 1'b1, we: 1'b0, addr: addr, wdata: '0, wstrb: '0};
    do step(taken); while (!taken[0]);
    clear_requests();
    if (!code[0].valid) fail("no code word after a read");
    status = ref_decode(code[0].code, addr, data);
    @(negedge clk);
    check_reads = 1'b1;
  endtask

  task automatic random_request(input int port, input int window_base, input int window);
    logic [TCM_ADDR_W-1:0] addr;
    addr = TCM_ADDR_W'(window_base + $urandom_range(window - 1));
    req[port].req   = $urandom_range(3) != 0;
    req[port].we    = $urandom_range(1);
    req[port].addr  = addr;
    req[port].wdata = {$urandom, $urandom};
    case ($urandom_range(
        3
    ))
      0: req[port].wstrb = '1;
      1: req[port].wstrb = TCM_STRB_W'(1) << $urandom_range(TCM_STRB_W - 1);
      default: req[port].wstrb = TCM_STRB_W'($urandom);
    endcase
  endtask

  task automatic random_traffic(input int cycles, input int window);
    int base;
    base = $urandom_range(TCM_WORDS - window);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      for (int port = 0; port < NUM_CORES; port++) begin
        if (port == 0 || split) random_request(port, base, window);
        else req[port] = '0;
      end
      @(negedge clk);
    end
    clear_requests();
  endtask

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------
  task automatic pulse_commit();
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
  endtask

  task automatic do_replay();
    int cycles = 0;
    replay = 1'b1;
    @(negedge clk);
    replay = 1'b0;
    while (!replay_done) begin
      @(negedge clk);
      cycles++;
      if (cycles > 2000) fail("replay never done");
    end
    @(negedge clk);
    if (undo_count != '0) fail("log not empty after replay");
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    clear_requests();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    for (int phys = 0; phys < TCM_WORDS; phys++) model[phys] = '0;
  endtask

  // Cycles until the TCM takes requests after reset
  task automatic wait_init();
    int cycles = 0;
    #1;
    while (!ready[0]) begin
      @(negedge clk);
      #1;
      cycles++;
      if (cycles > INIT_CYCLES) fail("TCM never ready after reset");
    end
    @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_random();
    for (int phase = 0; phase < 6; phase++) begin
      split     = phase % 3 == 0;
      half_swap = phase % 3 == 2;
      idle(4);
      scrub_en = phase >= 3;
      random_traffic(3000, phase % 2 == 0 ? 24 : 2000);
      wr_block = 1'b1;
      random_traffic(200, 64);
      wr_block = 1'b0;
      idle(4);
    end
    scrub_en = 1'b0;
    idle(4);
    check_image("after random traffic");
    if (reads_checked < 1000) fail("too few reads checked");
  endtask

  task automatic test_back_to_back();
    logic                  taken[NUM_CORES];
    logic [TCM_ADDR_W-1:0] addr;
    for (int trial = 0; trial < 200; trial++) begin
      split     = trial % 4 == 0;
      half_swap = trial % 4 == 3;
      idle(3);
      addr   = TCM_ADDR_W'($urandom);
      // Store then load in the next cycle
      req[0] = '{req: 1'b1, we: 1'b1, addr: addr, wdata: {$urandom, $urandom}, wstrb: '1};
      step(taken);
      if (!taken[0]) fail("store not taken");
      req[0] = '{req: 1'b1, we: 1'b0, addr: addr, wdata: '0, wstrb: '0};
      step(taken);
      if (!taken[0]) fail("load after store not taken");
      // Store then byte store in the next cycle, then load
      req[0] = '{req: 1'b1, we: 1'b1, addr: addr, wdata: {$urandom, $urandom}, wstrb: '1};
      do step(taken); while (!taken[0]);
      req[0] = '{
          req: 1'b1,
          we: 1'b1,
          addr: addr,
          wdata: {$urandom, $urandom},
          wstrb: TCM_STRB_W'(1) << (trial % TCM_STRB_W)
      };
      step(taken);
      if (!taken[0]) fail("byte store not taken");
      req[0] = '{req: 1'b1, we: 1'b0, addr: addr, wdata: '0, wstrb: '0};
      do step(taken); while (!taken[0]);
      // Store, load a neighbour in another bank, load the word
      req[0] = '{req: 1'b1, we: 1'b1, addr: addr, wdata: {$urandom, $urandom}, wstrb: 8'h0f};
      do step(taken); while (!taken[0]);
      req[0] = '{req: 1'b1, we: 1'b0, addr: addr ^ 14'h1, wdata: '0, wstrb: '0};
      step(taken);
      req[0] = '{req: 1'b1, we: 1'b0, addr: addr, wdata: '0, wstrb: '0};
      do step(taken); while (!taken[0]);
      idle(2);
    end
    check_image("after back-to-back");
  endtask

  task automatic test_scrub_collision();
    logic  [TCM_ADDR_W-1:0] target;
    int                     lead;
    int                     cycles;
    int                     status;
    data_t                  data;
    code_t                  word;
    split     = 1'b0;
    half_swap = 1'b0;
    for (int trial = 0; trial < 64; trial++) begin
      lead   = trial % 8 - 2;
      target = dut.scrub_addr_r + TCM_ADDR_W'(40 + $urandom_range(40));
      write_word(0, target, {$urandom, $urandom});
      idle(3);
      flip_bits(target, $urandom_range(ECC_CODE_W - 1), -1);
      scrub_en = 1'b1;
      cycles   = 0;
      while (dut.scrub_addr_r != target - TCM_ADDR_W'(lead)) begin
        @(negedge clk);
        cycles++;
        if (cycles > 500) fail("scrubber did not reach the word");
      end
      transfer(0, 1'b1, target, {$urandom, $urandom}, TCM_STRB_W'($urandom));
      idle(6);
      scrub_en = 1'b0;
      idle(3);
      peek(target, word);
      status = ref_decode(word, target, data);
      if (status != 0) fail($sformatf("word not clean after collision, lead %0d", lead));
      if (data != model[target]) fail($sformatf("stale write-back, lead %0d", lead));
      read_word(0, target);
    end
  endtask

  task automatic test_ecc();
    logic  [TCM_ADDR_W-1:0] addr;
    int                     status;
    int                     ce_before;
    int                     ue_before;
    data_t                  data;
    code_t                  word;
    split     = 1'b0;
    half_swap = 1'b0;

    // Single error: seen raw on a read, corrected by a byte write
    for (int trial = 0; trial < 20; trial++) begin
      addr = TCM_ADDR_W'($urandom);
      write_word(0, addr, {$urandom, $urandom});
      idle(3);
      flip_bits(addr, $urandom_range(ECC_CODE_W - 1), -1);
      read_decoded(addr, status, data);
      if (status != 1 || data != model[addr]) fail("single error not correctable on read");
      ce_before = ce_seen;
      transfer(0, 1'b1, addr, {$urandom, $urandom}, TCM_STRB_W'(1) << (trial % TCM_STRB_W));
      idle(4);
      if (ce_seen == ce_before) fail("no corrected pulse for a write over a single error");
      read_word(0, addr);
    end

    // Single error: corrected by the scrubber
    addr = dut.scrub_addr_r + TCM_ADDR_W'(100);
    flip_bits(addr, 5, -1);
    ce_before = ce_seen;
    scrub_en  = 1'b1;
    idle(300);
    scrub_en = 1'b0;
    idle(4);
    if (ce_seen == ce_before) fail("scrubber did not report a corrected word");
    peek(addr, word);
    if (ref_decode(word, addr, data) != 0 || data != model[addr])
      fail("scrubber did not write back");

    // Double error: flagged on read, by the scrubber and by a byte write
    addr = dut.scrub_addr_r + TCM_ADDR_W'(100);
    write_word(0, addr, {$urandom, $urandom});
    idle(3);
    flip_bits(addr, 3, 40);
    read_decoded(addr, status, data);
    if (status != 2) fail("double error not flagged on read");
    ue_before = ue_seen;
    scrub_en  = 1'b1;
    idle(300);
    scrub_en = 1'b0;
    idle(4);
    if (ue_seen == ue_before) fail("scrubber did not report an uncorrectable word");
    read_decoded(addr, status, data);
    if (status != 2) fail("scrubber changed an uncorrectable word");
    ue_before = ue_seen;
    transfer(0, 1'b1, addr, '0, 8'h01);
    idle(4);
    if (ue_seen == ue_before) fail("no uncorrectable pulse for a byte write");
    read_decoded(addr, status, data);
    if (status != 2) fail("byte write over an uncorrectable word made it clean");
    write_word(0, addr, 64'h0123_4567_89ab_cdef);
    idle(3);
    read_word(0, addr);

    // Address folding: a word read at another address is flagged
    for (int trial = 0; trial < 20; trial++) begin
      logic [TCM_ADDR_W-1:0] other;
      addr = TCM_ADDR_W'($urandom);
      write_word(0, addr, {$urandom, $urandom});
      idle(3);
      // One address bit, or an even number of them, is always caught
      other = addr ^ (TCM_ADDR_W'(1) << (trial % TCM_ADDR_W));
      if (trial >= TCM_ADDR_W) other = other ^ (TCM_ADDR_W'(1) << ((trial * 5 + 3) % TCM_ADDR_W));
      if (other == addr) other = addr ^ 14'h3;
      peek(addr, word);
      poke(other, word);
      read_decoded(other, status, data);
      if (status != 2) fail($sformatf("word of %0h read at %0h not flagged", addr, other));
      write_word(0, other, model[other]);
      idle(3);
    end
    check_image("after error tests");
  endtask

  // Writes to a set of words in lock mode, returns the distinct count
  task automatic epoch_writes(input int words, input int writes, input int base,
                              output int distinct);
    logic                  seen [int];
    logic [TCM_ADDR_W-1:0] addr;
    logic                  taken[NUM_CORES];
    distinct = 0;
    for (int count = 0; count < writes; count++) begin
      addr = TCM_ADDR_W'(base + $urandom_range(words - 1));
      req[0] = '{
          req: 1'b1,
          we: 1'b1,
          addr: addr,
          wdata: {$urandom, $urandom},
          wstrb: $urandom_range(1) ? '1 : TCM_STRB_W'($urandom)
      };
      do step(taken); while (!taken[0]);
      if (!seen.exists(int'(physical(0, addr)))) begin
        seen[int'(physical(0, addr))] = 1'b1;
        distinct++;
      end
      if ($urandom_range(3) == 0) begin
        req[0] = '{req: 1'b1, we: 1'b0, addr: addr, wdata: '0, wstrb: '0};
        do step(taken); while (!taken[0]);
      end
    end
    clear_requests();
    idle(4);
  endtask

  task automatic test_undo();
    data_t snapshot[TCM_WORDS];
    int    distinct;
    int    base;
    split     = 1'b0;
    half_swap = 1'b1;
    idle(FILTER_CLEAR_CYCLES);
    random_traffic(500, 4000);
    idle(4);
    for (int round = 0; round < 3; round++) begin
      // A commit right after a replay finds the spare bank not yet clear
      idle(FILTER_CLEAR_CYCLES);
      pulse_commit();
      if (undo_count != '0) fail("log not empty after commit");
      idle(FILTER_CLEAR_CYCLES);
      snapshot = model;
      base = $urandom_range(TCM_WORDS - 200);
      epoch_writes(150, 400, base, distinct);
      if (int'(undo_count) != distinct) begin
        fail($sformatf("log holds %0d entries for %0d words", undo_count, distinct));
      end
      // Second transient in the same epoch: the words are logged again
      do_replay();
      model = snapshot;
      check_image("after replay");
      idle(FILTER_CLEAR_CYCLES);
      epoch_writes(150, 300, base, distinct);
      if (int'(undo_count) != distinct) fail("filter not empty after replay");
      do_replay();
      model = snapshot;
      check_image("after second replay");
    end
  endtask

  task automatic test_undo_hw();
    data_t snapshot[TCM_WORDS];
    int    written;
    int    base;
    logic  taken[NUM_CORES];
    split        = 1'b0;
    half_swap    = 1'b0;
    undo_hw_mark = UNDO_PTR_W'(20);
    idle(FILTER_CLEAR_CYCLES);
    pulse_commit();
    idle(FILTER_CLEAR_CYCLES);
    snapshot = model;
    base     = $urandom_range(TCM_WORDS - 600);
    written  = 0;
    // Distinct words until writes are held
    forever begin
      req[0] = '{
          req: 1'b1,
          we: 1'b1,
          addr: TCM_ADDR_W'(base + written),
          wdata: {$urandom, $urandom},
          wstrb: '1
      };
      step(taken);
      if (taken[0]) written++;
      if (undo_hw !== (undo_count >= undo_hw_mark)) fail("high-water level wrong");
      if (!taken[0] && undo_count == UNDO_PTR_W'(UNDO_ENTRIES)) break;
      if (written > UNDO_ENTRIES) fail("more writes taken than log entries");
    end
    if (written != UNDO_ENTRIES) fail($sformatf("%0d writes taken before the hold", written));
    // Reads still pass while writes are held
    clear_requests();
    read_word(0, TCM_ADDR_W'(base));
    req[0] = '{req: 1'b1, we: 1'b1, addr: TCM_ADDR_W'(base), wdata: '0, wstrb: '1};
    repeat (5) begin
      step(taken);
      if (taken[0]) fail("write taken with a full log");
    end
    clear_requests();
    do_replay();
    model = snapshot;
    check_image("after full-log replay");
    undo_hw_mark = UNDO_PTR_W'(480);
  endtask

  task automatic test_undo_ecc();
    data_t snapshot[TCM_WORDS];
    int    undo_before;
    int    base;
    split     = 1'b0;
    half_swap = 1'b0;
    idle(FILTER_CLEAR_CYCLES);
    pulse_commit();
    idle(FILTER_CLEAR_CYCLES);
    snapshot = model;
    base = $urandom_range(TCM_WORDS - 20);
    for (int index = 0; index < 8; index++)
      write_word(0, TCM_ADDR_W'(base + index), {$urandom, $urandom});
    idle(4);
    if (undo_count != UNDO_PTR_W'(8)) fail("eight entries expected");
    // Entry 2 takes a single error, entry 5 a double error
    flip_log_bits(2, 17, -1);
    flip_log_bits(5, 9, 60);
    undo_before = undo_seen;
    do_replay();
    if (undo_seen == undo_before) fail("uncorrectable undo entry not reported");
    model = snapshot;
    for (int index = 0; index < 8; index++) begin
      code_t word;
      data_t data;
      if (index == 5) continue;
      peek(TCM_ADDR_W'(base + index), word);
      if (ref_decode(
              word, TCM_ADDR_W'(base + index), data
          ) != 0 || data != snapshot[base+index]) begin
        fail($sformatf("entry %0d not restored", index));
      end
    end
  endtask

  // Port 0 presents a read or a write, often to a logged word, in every
  // cycle from the replay request until the done pulse. None may be taken.
  task automatic test_replay_blocks();
    localparam int ENTRIES = 32;
    data_t                 snapshot[TCM_WORDS];
    logic [TCM_ADDR_W-1:0] addr;
    int                    base;
    int                    cycles;
    split     = 1'b0;
    half_swap = 1'b0;
    idle(FILTER_CLEAR_CYCLES);
    pulse_commit();
    idle(FILTER_CLEAR_CYCLES);
    snapshot = model;
    base = $urandom_range(TCM_WORDS - ENTRIES);
    for (int index = 0; index < ENTRIES; index++)
      write_word(0, TCM_ADDR_W'(base + index), {$urandom, $urandom});
    idle(4);
    if (undo_count != UNDO_PTR_W'(ENTRIES)) fail($sformatf("%0d entries expected", ENTRIES));

    replay = 1'b1;
    cycles = 0;
    while (!replay_done) begin
      addr   = TCM_ADDR_W'(base + (cycles * 5) % ENTRIES);
      req[0] = '{
          req: 1'b1,
          we: cycles % 3 != 2,
          addr: addr,
          wdata: {$urandom, $urandom},
          wstrb: cycles % 2 == 0 ? '1 : TCM_STRB_W'($urandom)
      };
      #1;
      if (ready[0]) fail($sformatf("port 0 ready %0d cycles into the replay", cycles));
      @(negedge clk);
      replay = 1'b0;
      cycles++;
      if (cycles > ENTRIES + 6) fail("replay not done within N + 6 cycles");
    end
    clear_requests();
    @(negedge clk);
    if (undo_count != '0) fail("log not empty after replay");

    model = snapshot;
    check_image("after replay under requests");
    read_word(0, TCM_ADDR_W'(base));
  endtask

  // --------------------------------------------------------------------------
  // Checkpoint engine
  // --------------------------------------------------------------------------
  data_t ckpt_model[2][STATE_WORDS];
  int    ckpt_words[2];

  task automatic capture(input int words, input int abort_at, output logic done);
    int buffer;
    int sent = 0;
    buffer = !active;
    cap_start = 1'b1;
    @(negedge clk);
    cap_start = 1'b0;
    if (!cap_open) fail("capture not open");
    done = 1'b0;
    while (sent < words) begin
      data_t data;
      if (sent == abort_at) begin
        ckpt_abort = 1'b1;
        @(negedge clk);
        ckpt_abort = 1'b0;
        save_valid = 1'b0;
        return;
      end
      save_valid = $urandom_range(2) != 0;
      data       = {$urandom, $urandom};
      save       = '{data: data, check: ref_check(data, '0), last: sent == words - 1};
      if (save_valid) begin
        ckpt_model[buffer][sent] = data;
        sent++;
      end
      @(negedge clk);
      if (cap_done) done = 1'b1;
    end
    save_valid = 1'b0;
    @(negedge clk);
    if (cap_done) done = 1'b1;
    if (!done) fail("no capture done");
    ckpt_words[buffer] = words;
  endtask

  task automatic restore(input int expect_ce, input int expect_ue);
    int   received = 0;
    int   cycles = 0;
    int   ce_before;
    int   ue_before;
    int   buffer;
    logic done = 1'b0;
    ce_before  = ckpt_ce_seen;
    ue_before  = ckpt_ue_seen;
    buffer     = active;
    rest_start = 1'b1;
    @(negedge clk);
    rest_start = 1'b0;
    while (!done) begin
      rest_ready = $urandom_range(3) != 0;
      #1;
      if (rest.valid && rest_ready) begin
        if (received >= ckpt_words[buffer]) fail("restore beat beyond the word count");
        if (rest.data != ckpt_model[buffer][received]) begin
          fail($sformatf(
               "restore word %0d is %h, expected %h",
               received,
               rest.data,
               ckpt_model[buffer][received]
               ));
        end
        if (rest.last != (received == ckpt_words[buffer] - 1)) fail("last flag wrong");
        received++;
      end
      if (rest_done) done = 1'b1;
      @(negedge clk);
      cycles++;
      if (cycles > 2000) fail("restore never done");
    end
    rest_ready = 1'b0;
    if (received != ckpt_words[buffer]) fail($sformatf("restored %0d words", received));
    idle(2);
    if ((ckpt_ce_seen > ce_before) != (expect_ce != 0)) fail("corrected pulse mismatch");
    if ((ckpt_ue_seen > ue_before) != (expect_ue != 0)) fail("uncorrectable pulse mismatch");
  endtask

  task automatic test_ckpt();
    logic done;
    int   words;
    int   old_active;
    ckpt_words[0] = 0;
    ckpt_words[1] = 0;
    if (active_words != '0) fail("checkpoint not empty after reset");
    restore(0, 0);
    for (int round = 0; round < 6; round++) begin
      words = round == 0 ? STATE_WORDS : $urandom_range(1, STATE_WORDS);
      old_active = active;
      capture(words, -1, done);
      if (!done) fail("capture not done");
      if (active != old_active) fail("active buffer changed before commit");
      ckpt_commit = 1'b1;
      @(negedge clk);
      ckpt_commit = 1'b0;
      if (active == old_active) fail("commit did not flip");
      if (int'(active_words) != words) fail("word count wrong");
      restore(0, 0);

      // A capture cut short keeps the older buffer
      old_active = active;
      capture(words, words / 2, done);
      if (active != old_active) fail("abort changed the active buffer");
      restore(0, 0);

      // Completed but aborted before commit
      capture($urandom_range(1, STATE_WORDS), -1, done);
      if (!done) fail("second capture not done");
      ckpt_abort = 1'b1;
      @(negedge clk);
      ckpt_abort = 1'b0;
      if (active != old_active) fail("abort after capture changed the active buffer");
      restore(0, 0);
    end

    // Single and double errors in the active buffer
    words = ckpt_words[active];
    flip_ckpt_bits(active, words - 1, 11, -1);
    restore(1, 0);
    flip_ckpt_bits(active, words - 1, 11, -1);
    flip_ckpt_bits(active, 0, 2, 70);
    begin
      int ue_before = ckpt_ue_seen;
      rest_start = 1'b1;
      @(negedge clk);
      rest_start = 1'b0;
      rest_ready = 1'b1;
      while (!rest_done) @(negedge clk);
      rest_ready = 1'b0;
      idle(2);
      if (ckpt_ue_seen == ue_before) fail("double error in the checkpoint not reported");
    end
  endtask

  // --------------------------------------------------------------------------
  // Write-data check
  // --------------------------------------------------------------------------
  localparam int STUCK_BIT = 5;
  localparam int PATH_DATA = 0;
  localparam int PATH_CHECK = 1;
  localparam int PATH_CHECK_ADDR = 2;
  localparam data_t STUCK_MASK = data_t'(1) << STUCK_BIT;

  // The whole net is forced, so that the forcing point stays a net
  task automatic stick(input int path, input logic value);
    case (path)
      PATH_DATA: begin
        if (value) force dut.issue_wdata = dut.issue_word | STUCK_MASK;
        else force dut.issue_wdata = dut.issue_word & ~STUCK_MASK;
      end
      PATH_CHECK: begin
        if (value) force dut.copy_wdata = dut.check_wdata[0] | STUCK_MASK;
        else force dut.copy_wdata = dut.check_wdata[0] & ~STUCK_MASK;
      end
      default: copy_addr_flip = TCM_ADDR_W'(1) << ($urandom_range(TCM_ADDR_W - 1));
    endcase
  endtask

  task automatic unstick();
    release dut.issue_wdata;
    release dut.copy_wdata;
    copy_addr_flip = '0;
  endtask

  // Walks the scrubber over one word and returns the uncorrectable pulses
  task automatic scrub_over(input logic [TCM_ADDR_W-1:0] phys, output int pulses);
    int ue_before;
    int cycles;
    ue_before = ue_seen;
    scrub_en  = 1'b1;
    cycles    = 0;
    while (dut.scrub_addr_r != phys + 1'b1) begin
      @(negedge clk);
      cycles++;
      if (cycles > 1000) fail("scrubber did not reach the word");
    end
    scrub_en = 1'b0;
    idle(4);
    pulses = ue_seen - ue_before;
  endtask

  // Every combination of skew, path and store width, each with a stuck bit
  // that differs from the stored bit and one that agrees with it
  task automatic test_write_path();
    logic  [TCM_ADDR_W-1:0] addr;
    logic  [TCM_STRB_W-1:0] strobes;
    logic                   value;
    logic                   differs;
    data_t                  wdata;
    data_t                  data;
    int                     status;
    int                     ue_before;
    int                     req_before;
    int                     pulses;
    data_t                  old_data;
    logic                   dropped;
    half_swap = 1'b0;
    for (int mode = 0; mode <= MAX_SKEW + 1; mode++) begin
      split = mode > MAX_SKEW;
      skew  = split ? '0 : SKEW_W'(mode);
      idle(4);
      for (int path = PATH_DATA; path <= PATH_CHECK_ADDR; path++) begin
        for (int kind = 0; kind < 4; kind++) begin
          if (split && path == PATH_CHECK_ADDR) continue;
          differs = kind < 2;
          strobes = kind % 2 == 0 ? '1 : 8'h01;
          addr    = dut.scrub_addr_r + TCM_ADDR_W'(60 + $urandom_range(60));
          if (split) addr[TCM_HALF_BIT] = 1'b0;
          write_word(0, addr, {$urandom, $urandom});
          idle(MAX_SKEW + 3);

          // Store with the bit stuck, then load at once and from the array
          value            = 1'($urandom_range(1));
          wdata            = {$urandom, $urandom};
          wdata[STUCK_BIT] = differs ^ value;
          if (path == PATH_CHECK_ADDR && !differs) continue;
          ue_before  = ue_seen;
          req_before = req_seen;
          old_data   = model[addr];
          dropped    = path == PATH_CHECK_ADDR;
          stick(path, value);
          transfer(0, 1'b1, addr, wdata, strobes);
          read_decoded(addr, status, data);
          unstick();
          idle(4);

          // A copy address that differs drops the write
          if (dropped) begin
            model[addr] = old_data;
            if (status != 0 || data != old_data) begin
              fail($sformatf("mode %0d strobes %h: word after a dropped write status %0d", mode,
                             strobes, status));
            end
            if (req_seen == req_before) fail("no request pulse for a copy address that differs");
            if (ue_seen != ue_before) fail("uncorrectable pulse for a dropped write");
          end else if (differs) begin
            if (status != 2) begin
              fail($sformatf("mode %0d path %0d strobes %h: forwarded word status %0d", mode, path,
                             strobes, status));
            end
            if (ue_seen == ue_before) fail("no uncorrectable pulse for a write whose paths differ");
          end else begin
            if (status != 0 || data != model[addr]) fail("stuck bit that agrees gave an error");
            if (ue_seen != ue_before) fail("uncorrectable pulse for a clean write");
          end
          if (dropped) differs = 1'b0;
          read_decoded(addr, status, data);
          if (differs && status != 2) fail($sformatf("mode %0d path %0d: stored word status %0d",
                                                     mode, path, status));
          if (!differs && status != 0) fail("stored word not clean");

          // The scrubber reports the word and leaves it
          scrub_over(addr, pulses);
          if (differs && pulses == 0) fail("scrubber missed a word whose paths differed");
          if (!differs && pulses != 0) fail("scrubber reported a clean word");
          read_decoded(addr, status, data);
          if (differs && status != 2) fail("scrubber changed the marked word");

          // A whole-word store makes it clean again
          write_word(0, addr, {$urandom, $urandom});
          idle(MAX_SKEW + 3);
          read_word(0, addr);
        end
      end
    end
    split = 1'b0;
    skew  = '0;
    idle(4);
    check_image("after write-path faults");
  endtask

  // Lock-mode traffic at every skew, with the scrubber and write blocks
  task automatic test_random_skew();
    split = 1'b0;
    for (int phase = 0; phase < 8; phase++) begin
      skew      = SKEW_W'(phase % 4);
      half_swap = phase >= 4;
      scrub_en  = phase % 3 != 0;
      idle(6);
      random_traffic(3000, phase % 2 == 0 ? 24 : 2000);
      wr_block = 1'b1;
      random_traffic(200, 64);
      wr_block = 1'b0;
      idle(6);
    end
    scrub_en = 1'b0;
    skew     = '0;
    idle(6);
    check_image("after random traffic with skew");
    if (reads_checked < 1000) fail("too few reads checked");
  endtask

  // Undo log and high-water hold with writes queued for the skew
  task automatic test_undo_skew();
    for (int round = 1; round <= MAX_SKEW; round++) begin
      skew = SKEW_W'(round);
      test_undo();
    end
    skew = SKEW_W'(MAX_SKEW);
    test_undo_hw();
    skew = '0;
  endtask

  // A core write in the cycle after the scrub read of a corrected word
  // cancels the write-back, so the bank takes a request in the write-back's
  // cycle and the word holds the merged data
  task automatic test_scrub_cancel();
    logic  [TCM_ADDR_W-1:0] target;
    logic  [TCM_ADDR_W-1:0] neighbour;
    logic                   taken     [NUM_CORES];
    int                     cycles;
    int                     status;
    data_t                  data;
    code_t                  word;
    split     = 1'b0;
    half_swap = 1'b0;
    skew      = '0;
    for (int trial = 0; trial < 32; trial++) begin
      target    = dut.scrub_addr_r + TCM_ADDR_W'(40 + $urandom_range(40));
      neighbour = target ^ (TCM_ADDR_W'(1) << (2 + $urandom_range(TCM_HALF_BIT - 3)));
      write_word(0, target, {$urandom, $urandom});
      idle(3);
      flip_bits(target, $urandom_range(ECC_CODE_W - 1), -1);

      // Stop in the cycle before the scrub read of the target
      scrub_en = 1'b1;
      cycles   = 0;
      #1;
      while (!(dut.scrub_issue && dut.scrub_addr_r == target)) begin
        @(negedge clk);
        #1;
        cycles++;
        if (cycles > 500) fail("scrubber did not reach the word");
      end
      @(negedge clk);

      // Core write in the next cycle, then a read in the write-back's slot
      req[0] = '{
          req: 1'b1,
          we: 1'b1,
          addr: target,
          wdata: {$urandom, $urandom},
          wstrb: TCM_STRB_W'($urandom)
      };
      step(taken);
      if (!taken[0]) fail("write after the scrub read not taken");
      req[0] = '{req: 1'b1, we: 1'b0, addr: neighbour, wdata: '0, wstrb: '0};
      #1;
      if (!ready[0]) fail("bank held for a cancelled write-back");
      step(taken);
      clear_requests();
      idle(6);
      scrub_en = 1'b0;
      idle(3);
      peek(target, word);
      status = ref_decode(word, target, data);
      if (status != 0 || data != model[target]) fail("word wrong after the cancelled write-back");
    end
  endtask

  // --------------------------------------------------------------------------
  // Compare verdict
  // --------------------------------------------------------------------------
  // Issue cycle of the last write to a watched word
  logic [TCM_ADDR_W-1:0] watch_addr = '0;
  int                    watch_issue_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && dut.issue_valid && dut.issue_addr == watch_addr) watch_issue_cycle = cycle_count;
  end

  // A write whose paths disagree is reported CMP_LAT + 1 cycles after it
  // issues when its compare was clean. When the compare mismatched, as for
  // a transient in core 1's write data, nothing is reported, and the replay
  // of the recovery restores the word.
  task automatic test_verdict();
    data_t                  snapshot[TCM_WORDS];
    logic  [TCM_ADDR_W-1:0] addr;
    logic  [TCM_STRB_W-1:0] strobes;
    logic                   value;
    data_t                  wdata;
    data_t                  data;
    code_t                  word;
    int                     status;
    int                     ue_before;
    split     = 1'b0;
    half_swap = 1'b0;
    for (int mode = 0; mode <= MAX_SKEW; mode++) begin
      skew = SKEW_W'(mode);
      idle(4);
      for (int trial = 0; trial < 16; trial++) begin
        addr       = TCM_ADDR_W'($urandom);
        strobes    = trial % 4 < 2 ? '1 : 8'h01;
        watch_addr = addr;
        write_word(0, addr, {$urandom, $urandom});
        idle(MAX_SKEW + 3);
        pulse_commit();
        snapshot = model;
        wdata = {$urandom, $urandom};
        ue_before = ue_seen;
        if (trial % 2 == 0) begin
          // Stuck check path, clean compare
          value            = 1'($urandom_range(1));
          wdata[STUCK_BIT] = !value;
          stick(PATH_CHECK, value);
          transfer(0, 1'b1, addr, wdata, strobes);
          idle(MAX_SKEW + 1);
          unstick();
          idle(CMP_LAT + 4);
          if (ue_seen != ue_before + 1) begin
            fail($sformatf("skew %0d: %0d pulses for a stuck check path", mode, ue_seen - ue_before));
          end
          if (ue_cycle - watch_issue_cycle != CMP_LAT + 1) begin
            fail($sformatf("skew %0d: report %0d cycles after the issue", mode,
                           ue_cycle - watch_issue_cycle));
          end
        end else begin
          // Transient in core 1's copy, mismatching compare
          transient_addr  = addr;
          transient_flip  = data_t'(1) << $urandom_range(7);
          transient_armed = 1'b1;
          transfer(0, 1'b1, addr, wdata, strobes);
          idle(MAX_SKEW + 1);
          transient_armed = 1'b0;
          idle(CMP_LAT + 4);
          if (ue_seen != ue_before) fail($sformatf("skew %0d: report for a mismatched compare", mode));
          peek(addr, word);
          if (ref_decode(word, addr, data) != 2) fail("transient did not reach the stored check bits");
        end
        read_decoded(addr, status, data);
        if (status != 2) fail($sformatf("skew %0d: word not uncorrectable after the write", mode));
        do_replay();
        model = snapshot;
        peek(addr, word);
        if (ref_decode(word, addr, data) != 0 || data != model[addr]) fail("replay did not restore");
        idle(FILTER_CLEAR_CYCLES);
      end
    end
    skew = '0;
    idle(4);
    check_image("after compare verdicts");
  endtask

  // --------------------------------------------------------------------------
  // Scrubber against skewed writes
  // --------------------------------------------------------------------------
  // Writes go to other words in the banks that the scrubber reads around
  // their issue cycles, so that they meet the scrub reads and write-backs.
  // Single errors planted ahead of the scrubber give a write-back for
  // nearly every scrub read.
  int scrub_read_cycle[TCM_BANKS];
  int near_issues = 0;
  int scrub_deferrals = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.issue_valid) begin
        if (dut.bank_busy[dut.issue_bank]) fail("write issued in a write slot");
        if (cycle_count - scrub_read_cycle[dut.issue_bank] <= 2) near_issues++;
      end
      if (dut.scrub_issue) scrub_read_cycle[dut.scrub_bank] = cycle_count;
      if (scrub_en && !dut.blocked && !dut.bank_busy[dut.scrub_bank] &&
          !dut.core_op[dut.scrub_bank] && dut.issue_ahead && dut.ahead_bank == dut.scrub_bank) begin
        scrub_deferrals++;
      end
    end
  end

  task automatic test_scrub_skew();
    logic [TCM_ADDR_W-1:0] ahead;
    logic [TCM_ADDR_W-1:0] planted;
    logic [TCM_ADDR_W-1:0] addr;
    int                    near_before;
    int                    deferrals_before;
    int                    ce_before;
    int                    cycles;
    split     = 1'b0;
    half_swap = 1'b0;
    for (int bank = 0; bank < TCM_BANKS; bank++) scrub_read_cycle[bank] = -100;
    for (int mode = 0; mode <= MAX_SKEW; mode++) begin
      skew = SKEW_W'(mode);
      idle(6);
      near_before      = near_issues;
      deferrals_before = scrub_deferrals;
      ce_before        = ce_seen;
      planted          = dut.scrub_addr_r;
      scrub_en         = 1'b1;
      // Loads return the raw code word, which may hold a planted error
      check_reads      = 1'b0;
      for (int cycle = 0; cycle < 5000; cycle++) begin
        ahead = dut.scrub_addr_r + TCM_ADDR_W'(8);
        if (ahead != planted) begin
          flip_bits(ahead, $urandom_range(ECC_CODE_W - 1), -1);
          planted = ahead;
        end
        addr = dut.scrub_addr_r + TCM_ADDR_W'(mode) - TCM_ADDR_W'($urandom_range(2));
        addr = addr ^ (TCM_ADDR_W'(1) << (2 + $urandom_range(TCM_HALF_BIT - 3)));
        req[0].req   = $urandom_range(3) != 0;
        req[0].we    = $urandom_range(7) != 0;
        req[0].addr  = addr;
        req[0].wdata = {$urandom, $urandom};
        req[0].wstrb = $urandom_range(1) ? '1 : TCM_STRB_W'($urandom);
        // Commits keep the undo log from holding writes
        commit       = cycle % 256 == 255;
        @(negedge clk);
      end
      commit = 1'b0;
      clear_requests();
      @(negedge clk);
      check_reads = 1'b1;
      cycles = 0;
      while (dut.scrub_addr_r != planted + 1'b1) begin
        @(negedge clk);
        cycles++;
        if (cycles > 100) fail("scrubber did not pass the planted words");
      end
      scrub_en = 1'b0;
      idle(6);
      if (near_issues - near_before < 200) begin
        fail($sformatf("skew %0d: %0d writes near scrub reads", mode, near_issues - near_before));
      end
      if (ce_seen - ce_before < 500) fail($sformatf("skew %0d: too few corrected words", mode));
      if (mode >= 2 && scrub_deferrals == deferrals_before) begin
        fail($sformatf("skew %0d: the scrubber never gave way to a write", mode));
      end
      $display("skew %0d: %0d writes near scrub reads, %0d scrub deferrals, %0d corrected", mode,
               near_issues - near_before, scrub_deferrals - deferrals_before, ce_seen - ce_before);
    end
    skew = '0;
    idle(6);
    check_image("after skewed writes against the scrubber");
  endtask

  // --------------------------------------------------------------------------
  // Request check
  // --------------------------------------------------------------------------
  // Core 0's write enable, one strobe or one address bit is held wrong inside
  // the controller for one access at every skew: a store taken as a load, a
  // load taken as a store, and a store with a strobe or address bit changed.
  // The write must be dropped and reported on the request source alone.
  localparam int REQUEST_STORE_AS_LOAD = 0;
  localparam int REQUEST_LOAD_AS_STORE = 1;
  localparam int REQUEST_STROBE = 2;
  localparam int REQUEST_ADDRESS = 3;

  int request_bit = 0;

  task automatic test_request_check();
    logic  [TCM_ADDR_W-1:0] addr;
    logic  [TCM_ADDR_W-1:0] other;
    logic  [TCM_STRB_W-1:0] strobes;
    int                     req_before;
    int                     ue_before;
    int                     status;
    data_t                  old_data;
    data_t                  old_other;
    data_t                  data;
    split     = 1'b0;
    half_swap = 1'b0;
    for (int mode = 0; mode <= MAX_SKEW; mode++) begin
      skew = SKEW_W'(mode);
      idle(4);
      for (int kind = REQUEST_STORE_AS_LOAD; kind <= REQUEST_ADDRESS; kind++) begin
        addr      = TCM_ADDR_W'($urandom_range(TCM_WORDS - 1));
        request_bit = $urandom_range(kind == REQUEST_STROBE ? TCM_STRB_W - 1 : TCM_ADDR_W - 1);
        other = kind == REQUEST_ADDRESS ? addr ^ (TCM_ADDR_W'(1) << request_bit) : addr;
        strobes   = TCM_STRB_W'($urandom);
        write_word(0, addr, {$urandom, $urandom});
        idle(MAX_SKEW + 3);
        old_data   = model[addr];
        old_other  = model[other];
        req_before = req_seen;
        ue_before  = ue_seen;

        check_valid = 1'b0;
        check_reads = 1'b0;
        case (kind)
          REQUEST_STORE_AS_LOAD: force dut.lead_we = 1'b0;
          REQUEST_LOAD_AS_STORE: force dut.lead_we = 1'b1;
          REQUEST_STROBE: force dut.lead_wstrb = req[0].wstrb ^ (TCM_STRB_W'(1) << request_bit);
          default: force dut.lead_addr = req[0].addr ^ (TCM_ADDR_W'(1) << request_bit);
        endcase
        transfer(0, kind != REQUEST_LOAD_AS_STORE, addr, {$urandom, $urandom}, strobes);
        idle(1);
        release dut.lead_we;
        release dut.lead_wstrb;
        release dut.lead_addr;
        idle(MAX_SKEW + CMP_LAT + 4);
        check_valid = 1'b1;
        check_reads = 1'b1;

        model[addr]  = old_data;
        model[other] = old_other;
        if (req_seen == req_before) begin
          fail($sformatf("skew %0d kind %0d: no request pulse", mode, kind));
        end
        if (ue_seen != ue_before) fail($sformatf("skew %0d kind %0d: uncorrectable pulse", mode, kind));
        read_decoded(addr, status, data);
        if (status != 0 || data != old_data) begin
          fail($sformatf("skew %0d kind %0d: word written, status %0d", mode, kind, status));
        end
        read_decoded(other, status, data);
        if (status != 0 || data != old_other) begin
          fail($sformatf("skew %0d kind %0d: other word written, status %0d", mode, kind, status));
        end
      end
    end
    skew = '0;
    idle(4);
    check_image("after wrong request bits");
  endtask

  // --------------------------------------------------------------------------
  // Read write-back
  // --------------------------------------------------------------------------
  // Read through one port and decode with the reference decoder
  task automatic read_port_decoded(input int port, input logic [TCM_ADDR_W-1:0] addr,
                                   output int status, output data_t data);
    logic taken[NUM_CORES];
    check_reads = 1'b0;
    clear_requests();
    req[port] = '{req: 1'b1, we: 1'b0, addr: addr, wdata: '0, wstrb: '0};
    do step(taken); while (!taken[port]);
    clear_requests();
    if (!code[port].valid) fail("no code word after a read");
    status = ref_decode(code[port].code, addr, data);
    @(negedge clk);
    check_reads = 1'b1;
  endtask

  // Words with one flipped bit each are read back to back on each port, in
  // lock mode at every skew and in split mode. Each read counts one
  // correction and every word is written back with the scrubber off.
  task automatic test_read_repair();
    logic [TCM_ADDR_W-1:0] addr [4];
    int                    port;
    int                    status;
    int                    ce_before;
    data_t                 data;
    code_t                 word;
    half_swap = 1'b0;
    scrub_en  = 1'b0;
    for (int mode = 0; mode <= MAX_SKEW + 1; mode++) begin
      split = mode > MAX_SKEW;
      skew  = split ? '0 : SKEW_W'(mode);
      idle(4);
      for (int round = 0; round < 8; round++) begin
        port = split ? round % NUM_CORES : 0;
        for (int k = 0; k < 4; k++) begin
          addr[k] = TCM_ADDR_W'($urandom_range(TCM_WORDS - 1));
          if (split) addr[k][TCM_HALF_BIT] = 1'(port);
          for (int j = 0; j < k; j++) if (addr[j] == addr[k]) addr[k] = addr[k] ^ TCM_ADDR_W'(4);
          write_word(port, addr[k], {$urandom, $urandom});
        end
        idle(MAX_SKEW + 3);
        for (int k = 0; k < 4; k++) flip_bits(physical(port, addr[k]), $urandom_range(ECC_CODE_W - 1), -1);
        ce_before = ce_seen;
        for (int k = 0; k < 4; k++) begin
          read_port_decoded(port, addr[k], status, data);
          if (status != 1 || data != model[physical(port, addr[k])]) begin
            fail($sformatf("mode %0d: read of a flipped word status %0d", mode, status));
          end
        end
        idle(8);
        if (ce_seen - ce_before != 4) begin
          fail($sformatf("mode %0d: %0d corrections counted for 4 reads", mode, ce_seen - ce_before));
        end
        for (int k = 0; k < 4; k++) begin
          peek(physical(port, addr[k]), word);
          if (ref_decode(word, physical(port, addr[k]), data) != 0) begin
            fail($sformatf("mode %0d: word %0h not written back", mode, physical(port, addr[k])));
          end
        end
      end
    end
    split = 1'b0;
    skew  = '0;
    idle(4);
    check_image("after read write-backs");
  endtask

  // Reads of another word in the same bank keep a queued write-back from
  // issuing. A store to the queued word, or a replay that restores it, must
  // drop the entry. The replay starts 0 to 3 cycles after the last read, so
  // that a write-back issued just before it is still in flight.
  task automatic hold_bank(input logic [TCM_ADDR_W-1:0] addr, input int cycles);
    check_reads = 1'b0;
    req[0] = '{req: 1'b1, we: 1'b0, addr: addr, wdata: '0, wstrb: '0};
    repeat (cycles) @(negedge clk);
    clear_requests();
    check_reads = 1'b1;
  endtask

  function automatic logic repair_queued(input logic [TCM_ADDR_W-1:0] addr);
    for (int slot = 0; slot < NUM_CORES * 2; slot++) begin
      if (dut.repair_valid_r[slot] && dut.repair_addr_r[slot] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic test_repair_cancel();
    logic  [TCM_ADDR_W-1:0] target;
    logic  [TCM_ADDR_W-1:0] neighbour;
    int                     status;
    data_t                  data;
    data_t                  snapshot [TCM_WORDS];
    split     = 1'b0;
    half_swap = 1'b0;
    scrub_en  = 1'b0;
    for (int trial = 0; trial < 16; trial++) begin
      skew = SKEW_W'(trial % (MAX_SKEW + 1));
      idle(4);
      target    = TCM_ADDR_W'($urandom_range(TCM_WORDS - 1));
      neighbour = target ^ (TCM_ADDR_W'(1) << (2 + $urandom_range(TCM_HALF_BIT - 3)));

      // A store to the queued word
      write_word(0, target, {$urandom, $urandom});
      idle(MAX_SKEW + 3);
      flip_bits(target, $urandom_range(ECC_CODE_W - 1), -1);
      read_port_decoded(0, target, status, data);
      hold_bank(neighbour, 6);
      if (!repair_queued(target)) fail("no write-back queued for a corrected read");
      write_word(0, target, {$urandom, $urandom});
      idle(MAX_SKEW + 1);
      if (repair_queued(target)) fail("write-back still queued after a store to the word");
      idle(4);

      // A replay of the queued word
      pulse_commit();
      idle(2);
      snapshot = model;
      write_word(0, target, {$urandom, $urandom});
      idle(MAX_SKEW + 3);
      flip_bits(target, $urandom_range(ECC_CODE_W - 1), -1);
      read_port_decoded(0, target, status, data);
      hold_bank(neighbour, 4 + trial % 4);
      if (trial % 4 == 0 && !repair_queued(target)) fail("no write-back queued before the replay");
      idle(trial % 4);
      do_replay();
      model = snapshot;
      if (repair_queued(target)) fail("write-back still queued after the replay");
      idle(8);
      read_decoded(target, status, data);
      if (status != 0 || data != model[target]) fail("replayed word changed after the replay");
      idle(FILTER_CLEAR_CYCLES);
    end
    skew = '0;
    idle(4);
    check_image("after cancelled write-backs");
  endtask

  // --------------------------------------------------------------------------
  // Stuck bits inside the banks
  // --------------------------------------------------------------------------
  // One bit of a decoder output or of the pending-write register is held in
  // the bank of the word under test, during two byte stores to the word at
  // every skew, or during a scrub of the word. Each point is forced from a
  // block of its own, so that the forced value follows its source, and
  // released from the test, because a level block that releases can miss a
  // later move of the net's driver.
  localparam int STICK_DATA = 0;
  localparam int STICK_COPY = 1;
  localparam int STICK_PENDING = 2;

  logic  [STICK_PENDING:0] stick_on = '0;
  int                      stick_bank_index = 0;
  data_t                   stick_mask = '0;
  logic                    stick_value = 1'b0;

  function automatic data_t stuck_bits(input data_t data);
    return stick_value ? data | stick_mask : data & ~stick_mask;
  endfunction

  for (genvar bank = 0; bank < TCM_BANKS; bank++) begin : g_stick
    always @(*) begin
      if (stick_on[STICK_DATA] && stick_bank_index == bank)
        force dut.g_bank[bank].u_bank.old_data = stuck_bits(dut.g_bank[bank].u_bank.data_decoded);
    end

    always @(*) begin
      if (stick_on[STICK_COPY] && stick_bank_index == bank)
        force dut.g_bank[bank].u_bank.copy_old_data =
            stuck_bits(dut.g_bank[bank].u_bank.copy_decoded);
    end

    always @(*) begin
      if (stick_on[STICK_PENDING] && stick_bank_index == bank)
        force dut.g_bank[bank].u_bank.pend_data = stuck_bits(dut.g_bank[bank].u_bank.pend_data_r);
    end
  end

// verilog_format: off
`define TB_UNSTICK(bank) \
  bank: begin \
    release dut.g_bank[bank].u_bank.old_data; \
    release dut.g_bank[bank].u_bank.copy_old_data; \
    release dut.g_bank[bank].u_bank.pend_data; \
  end
// verilog_format: on

  task automatic stick_bank(input int point, input int bank, input logic on);
    if (on) begin
      stick_bank_index = bank;
      stick_on[point]  = 1'b1;
      return;
    end
    stick_on = '0;
    case (bank)
      `TB_UNSTICK(0)
      `TB_UNSTICK(1)
      `TB_UNSTICK(2)
      `TB_UNSTICK(3)
      `TB_UNSTICK(4)
      `TB_UNSTICK(5)
      `TB_UNSTICK(6)
      `TB_UNSTICK(7)
      default: fail("no such bank");
    endcase
  endtask

`undef TB_UNSTICK

  task automatic test_bank_stick();
    logic  [TCM_ADDR_W-1:0] addr;
    logic  [TCM_STRB_W-1:0] first;
    logic  [TCM_STRB_W-1:0] second;
    logic                   taken      [ NUM_CORES];
    int                     byte_index;
    int                     bit_index;
    int                     status;
    int                     ue_before;
    int                     ce_before;
    int                     pulses;
    data_t                  data;
    data_t                  old_data;
    data_t                  snapshot   [TCM_WORDS];
    code_t                  word;
    code_t                  flipped;
    split     = 1'b0;
    half_swap = 1'b0;
    scrub_en  = 1'b0;
    for (int mode = 0; mode <= MAX_SKEW; mode++) begin
      skew = SKEW_W'(mode);
      idle(4);

      // Two byte stores back to back, the second merged through the register
      for (int point = STICK_DATA; point <= STICK_PENDING; point++) begin
        addr = TCM_ADDR_W'($urandom_range(TCM_WORDS - 1));
        write_word(0, addr, {$urandom, $urandom});
        idle(MAX_SKEW + 3);
        pulse_commit();
        idle(2);
        snapshot    = model;
        old_data    = model[addr];
        byte_index  = $urandom_range(TCM_STRB_W - 1);
        bit_index   = byte_index * 8 + $urandom_range(7);
        first       = TCM_STRB_W'(1) << ((byte_index + 1) % TCM_STRB_W);
        second      = TCM_STRB_W'(1) << ((byte_index + 2) % TCM_STRB_W);
        stick_mask  = data_t'(1) << bit_index;
        stick_value = !old_data[bit_index];
        ue_before   = ue_seen;
        ce_before   = ce_seen;
        check_reads = 1'b0;
        stick_bank(point, bank_of(addr), 1'b1);
        req[0] = '{req: 1'b1, we: 1'b1, addr: addr, wdata: {$urandom, $urandom}, wstrb: first};
        do step(taken); while (!taken[0]);
        req[0] = '{req: 1'b1, we: 1'b1, addr: addr, wdata: {$urandom, $urandom}, wstrb: second};
        step(taken);
        if (!taken[0]) fail($sformatf("skew %0d: second byte store not taken at once", mode));
        idle(MAX_SKEW + 4);
        stick_bank(point, bank_of(addr), 1'b0);
        idle(CMP_LAT + 4);
        read_decoded(addr, status, data);

        // The second store is written through the stuck bit as well, and
        // the read then writes it back corrected
        if (point == STICK_PENDING) begin
          if (status == 2 || data != model[addr]) begin
            fail($sformatf("skew %0d: stuck pending-write bit lost data, status %0d", mode, status));
          end
          if (ce_seen == ce_before) fail("no correction for a stuck pending-write bit");
          if (ue_seen != ue_before) fail("uncorrectable pulse for a stuck pending-write bit");
          idle(8);
          peek(addr, word);
          if (ref_decode(word, addr, data) != 0) fail("word not written back after the read");
        end else begin
          if (status != 2) begin
            fail($sformatf("skew %0d point %0d: word stored with status %0d", mode, point, status));
          end
          if (ue_seen == ue_before) fail("no uncorrectable pulse for a stuck decoder bit");
          do_replay();
          model = snapshot;
          read_decoded(addr, status, data);
          if (status != 0 || data != old_data) fail("replay did not restore the word");
          idle(FILTER_CLEAR_CYCLES);
        end
      end

      // Scrub write-back over a stuck decoder bit
      for (int point = STICK_DATA; point <= STICK_COPY; point++) begin
        addr = dut.scrub_addr_r + TCM_ADDR_W'(40 + $urandom_range(40));
        write_word(0, addr, {$urandom, $urandom});
        idle(MAX_SKEW + 3);
        bit_index = $urandom_range(TCM_DATA_W - 1);
        flip_bits(addr, (bit_index + 1 + $urandom_range(TCM_DATA_W - 2)) % TCM_DATA_W, -1);
        peek(addr, flipped);
        stick_mask       = data_t'(1) << bit_index;
        stick_value = !model[addr][bit_index];
        stick_bank(point, bank_of(addr), 1'b1);
        scrub_over(addr, pulses);
        stick_bank(point, bank_of(addr), 1'b0);
        if (pulses == 0) fail($sformatf("skew %0d point %0d: stuck scrub bit not reported", mode, point));
        peek(addr, word);
        if (word != flipped) fail("scrub wrote back through a stuck decoder bit");
        write_word(0, addr, {$urandom, $urandom});
        idle(MAX_SKEW + 3);
      end
    end
    skew = '0;
    idle(4);
    check_image("after stuck bank bits");
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    clear_requests();
    @(negedge clk);
    reset_dut();
    wait_init();
    check_image("after initialization");
    case (test_name)
      "random":          test_random();
      "back_to_back":    test_back_to_back();
      "scrub_collision": test_scrub_collision();
      "ecc":             test_ecc();
      "undo":            test_undo();
      "undo_hw":         test_undo_hw();
      "undo_ecc":        test_undo_ecc();
      "replay_blocks":   test_replay_blocks();
      "ckpt":            test_ckpt();
      "write_path":      test_write_path();
      "random_skew":     test_random_skew();
      "undo_skew":       test_undo_skew();
      "scrub_cancel":    test_scrub_cancel();
      "verdict":         test_verdict();
      "scrub_skew":      test_scrub_skew();
      "request_check":   test_request_check();
      "read_repair":     test_read_repair();
      "repair_cancel":   test_repair_cancel();
      "bank_stick":      test_bank_stick();
      default:           fail("unknown test");
    endcase
    idle(4);
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    fail("timeout");
  end

endmodule

// ============================================================================
// tb_regs.sv  Register block, watchdog and clock monitor testbench
// ============================================================================

`timescale 1ps / 1ps

module tb_regs;

  import hwd_pkg::*;
  import hwd_tr_tree_pkg::*;

  // --------------------------------------------------------------------------
  // Clocks and resets
  // --------------------------------------------------------------------------
  // A core half period of 1,176 ps gives 8.5 core cycles per reference cycle.
  localparam int NOMINAL_HALF_PS = 1176;
  localparam int REF_HALF_PS = 10000;

  int unsigned core_half_ps = NOMINAL_HALF_PS;
  bit          ref_running = 1'b1;
  logic        clk = 1'b0;
  logic        ref_clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        ref_rst_n = 1'b0;

  initial begin
    forever begin
      #(core_half_ps);
      clk = ~clk;
    end
  end

  initial begin
    forever begin
      #(REF_HALF_PS);
      if (ref_running) begin
        ref_clk = ~ref_clk;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic                     psel = 1'b0;
  logic                     penable = 1'b0;
  logic                     pwrite = 1'b0;
  logic   [           11:0] paddr = '0;
  logic   [           31:0] pwdata = '0;
  logic   [            3:0] pstrb = '0;
  logic   [           31:0] prdata;
  logic                     pready;
  logic                     pslverr;
  logic   [           31:0] pair_prdata;
  logic                     pair_pready;
  logic                     pair_pslverr;

  logic   [            1:0] skew;
  logic   [           31:0] epoch_timer;
  logic   [            2:0] fault_limit;
  logic   [            7:0] clear_epochs;
  logic   [            6:0] hw_bursts;
  logic   [            9:0] hw_beats;
  logic   [            9:0] undo_hw;
  logic   [           15:0] selftest_period;
  logic                     scrub_en;
  logic                     split_req;
  logic                     lock_src;
  logic                     sw_close;
  logic                     selftest_req;
  logic   [           27:0] region_base         [    NUM_REGIONS];
  logic   [           27:0] region_limit        [    NUM_REGIONS];
  logic   [NUM_REGIONS-1:0] region_en;
  react_e                   react               [        NUM_SRC];
  logic   [    NUM_SRC-1:0] inject;
  logic   [    NUM_SRC-1:0] status_clear;
  logic                     wdt_enable;
  logic   [           23:0] wdt_min;
  logic   [           23:0] wdt_max;
  logic                     wdt_kick;
  logic                     wdt_bad_kick;
  logic                     clkmon_enable;
  logic   [           15:0] clkmon_window;
  logic   [           23:0] clkmon_low;
  logic   [           23:0] clkmon_high;
  tr_t                      src_reg;
  tr_t                      src_reg_ce;
  tr_t                      src_wdt;
  tr_t                      src_clkmon;
  tr_t                      src_ref_rst;
  tr_t                      src_ref_stop;
  logic   [           23:0] clkmon_count;
  logic                     ref_in_reset;
  logic                     ref_known;
  logic                     ref_quiet;

  logic                     mode = 1'b0;
  logic                     failstop = 1'b0;
  logic                     fence_open = 1'b0;
  logic                     active_ckpt = 1'b0;
  logic   [            3:0] seq_state = '0;
  logic   [            2:0] fault_count = '0;
  logic   [            8:0] ckpt_words = '0;
  logic   [    NUM_SRC-1:0] fcu_status = '0;
  logic                     first_valid = 1'b0;
  logic   [            5:0] first_src = '0;
  logic   [           31:0] epoch_count = '0;
  logic   [           31:0] stall_cycles = '0;
  logic   [           31:0] close_count         [NUM_CLOSE_CAUSE];
  logic   [           31:0] selftest_count = '0;
  logic   [           31:0] recovery_count = '0;
  logic   [            2:0] core_mask = '0;
  logic   [            2:0] core_retired = '0;
  logic   [            2:0] fwd_count           [        3];
  logic   [           31:0] resync_count = '0;

  initial begin
    foreach (close_count[cause]) close_count[cause] = '0;
    foreach (fwd_count[core]) fwd_count[core] = '0;
  end

  // Select sweep drive, both copies driven alike
  logic                sweep = 1'b0;
  logic                sweep_spread = 1'b0;
  logic [SELECT_W-1:0] sweep_select = '0;
  logic [ NUM_SRC-1:0] sweep_inject = '0;
  logic [SELECT_W-1:0] sweep_flip = '0;
  logic [ NUM_SRC-1:0] sweep_walk = '0;
  logic                sweep_hold = 1'b0;
  tr_t                 repair_hold;
  tr_t                 three_repair_hold;
  logic [SELECT_W-1:0] select              [NUM_SRC];
  logic [SELECT_W-1:0] select_check        [NUM_SRC];
  logic [ NUM_SRC-1:0] gate_inject;
  logic [ NUM_SRC-1:0] gate_check;
  logic [ NUM_SRC-1:0] stop_check;

  hwd_regs u_regs (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_apb_rst_n      (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (3'b000),
      .o_prdata         (pair_prdata),
      .o_pready         (pair_pready),
      .o_pslverr        (pair_pslverr),
      .o_skew           (skew),
      .o_epoch_timer    (epoch_timer),
      .o_fault_limit    (fault_limit),
      .o_clear_epochs   (clear_epochs),
      .o_hw_bursts      (hw_bursts),
      .o_hw_beats       (hw_beats),
      .o_undo_hw        (undo_hw),
      .o_selftest_period(selftest_period),
      .o_scrub_en       (scrub_en),
      .o_split_req      (split_req),
      .o_lock_src       (lock_src),
      .o_sw_close       (sw_close),
      .o_selftest_req   (selftest_req),
      .o_region_base    (region_base),
      .o_region_limit   (region_limit),
      .o_region_en      (region_en),
      .o_react          (react),
      .o_inject         (inject),
      .o_status_clear   (status_clear),
      .i_sweep          (sweep),
      .i_sweep_spread   (sweep_spread),
      .i_sweep_select   (sweep_select),
      .i_sweep_inject   (sweep_inject),
      .i_sweep_flip     (sweep_flip),
      .i_sweep_walk     (sweep_walk),
      .i_check_sweep    (sweep),
      .i_check_spread   (sweep_spread),
      .i_check_select   (sweep_select),
      .i_check_inject   (sweep_inject),
      .i_check_flip     (sweep_flip),
      .i_check_walk     (sweep_walk),
      .i_sweep_hold     (sweep_hold),
      .i_check_hold     (sweep_hold),
      .o_select         (select),
      .o_select_check   (select_check),
      .o_gate_inject    (gate_inject),
      .o_gate_check     (gate_check),
      .o_stop_check     (stop_check),
      .o_repair_hold    (repair_hold),
      .o_wdt_enable     (wdt_enable),
      .o_wdt_min        (wdt_min),
      .o_wdt_max        (wdt_max),
      .o_wdt_kick       (wdt_kick),
      .o_wdt_bad_kick   (wdt_bad_kick),
      .o_clkmon_enable  (clkmon_enable),
      .o_clkmon_window  (clkmon_window),
      .o_clkmon_low     (clkmon_low),
      .o_clkmon_high    (clkmon_high),
      .i_mode           (mode),
      .i_failstop       (failstop),
      .i_fence_open     (fence_open),
      .i_active_ckpt    (active_ckpt),
      .i_seq_state      (seq_state),
      .i_fault_count    (fault_count),
      .i_ckpt_words     (ckpt_words),
      .i_fcu_status     (fcu_status),
      .i_first_valid    (first_valid),
      .i_first_src      (first_src),
      .i_epoch_count    (epoch_count),
      .i_stall_cycles   (stall_cycles),
      .i_close_count    (close_count),
      .i_selftest_count (selftest_count),
      .i_recovery_count (recovery_count),
      .i_clkmon_count   (clkmon_count),
      .i_ref_in_reset   (ref_in_reset),
      .i_ref_known      (ref_known),
      .i_core_mask      (core_mask),
      .i_core_retired   (core_retired),
      .i_fwd_count      (fwd_count),
      .i_resync_count   (resync_count),
      .o_src_reg        (src_reg),
      .o_src_reg_ce     (src_reg_ce)
  );

  // --------------------------------------------------------------------------
  // Register block of the 3-core build
  // --------------------------------------------------------------------------
  // It sees every access of the APB driver, and its response is read only
  // while use_three is set.
  bit                         use_three = 1'b0;
  logic   [             31:0] three_prdata;
  logic                       three_pready;
  logic                       three_pslverr;
  logic   [              1:0] three_skew;
  react_e                     three_react          [  NUM_SRC];
  tr_t                        three_src_reg;
  tr_t                        three_src_reg_ce;
  logic   [             31:0] three_epoch_timer;
  logic   [              2:0] three_fault_limit;
  logic   [              7:0] three_clear_epochs;
  logic   [              6:0] three_hw_bursts;
  logic   [              9:0] three_hw_beats;
  logic   [              9:0] three_undo_hw;
  logic   [             15:0] three_selftest_period;
  logic                       three_scrub_en;
  logic                       three_split_req;
  logic                       three_lock_src;
  logic                       three_sw_close;
  logic                       three_selftest_req;
  logic   [             27:0] three_region_base    [NUM_REGIONS];
  logic   [             27:0] three_region_limit   [NUM_REGIONS];
  logic   [  NUM_REGIONS-1:0] three_region_en;
  logic   [      NUM_SRC-1:0] three_inject;
  logic   [      NUM_SRC-1:0] three_status_clear;
  logic   [     SELECT_W-1:0] three_select         [  NUM_SRC];
  logic   [     SELECT_W-1:0] three_select_check   [  NUM_SRC];
  logic   [      NUM_SRC-1:0] three_gate_inject;
  logic   [      NUM_SRC-1:0] three_gate_check;
  logic   [      NUM_SRC-1:0] three_stop_check;
  logic                       three_wdt_enable;
  logic   [             23:0] three_wdt_min;
  logic   [             23:0] three_wdt_max;
  logic                       three_wdt_kick;
  logic                       three_wdt_bad_kick;
  logic                       three_clkmon_enable;
  logic   [             15:0] three_clkmon_window;
  logic   [             23:0] three_clkmon_low;
  logic   [             23:0] three_clkmon_high;

  hwd_regs #(
      .CORES(3)
  ) u_regs_three (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_apb_rst_n      (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (3'b000),
      .o_prdata         (three_prdata),
      .o_pready         (three_pready),
      .o_pslverr        (three_pslverr),
      .o_skew           (three_skew),
      .o_epoch_timer    (three_epoch_timer),
      .o_fault_limit    (three_fault_limit),
      .o_clear_epochs   (three_clear_epochs),
      .o_hw_bursts      (three_hw_bursts),
      .o_hw_beats       (three_hw_beats),
      .o_undo_hw        (three_undo_hw),
      .o_selftest_period(three_selftest_period),
      .o_scrub_en       (three_scrub_en),
      .o_split_req      (three_split_req),
      .o_lock_src       (three_lock_src),
      .o_sw_close       (three_sw_close),
      .o_selftest_req   (three_selftest_req),
      .o_region_base    (three_region_base),
      .o_region_limit   (three_region_limit),
      .o_region_en      (three_region_en),
      .o_react          (three_react),
      .o_inject         (three_inject),
      .o_status_clear   (three_status_clear),
      .i_sweep          (sweep),
      .i_sweep_spread   (sweep_spread),
      .i_sweep_select   (sweep_select),
      .i_sweep_inject   (sweep_inject),
      .i_sweep_flip     (sweep_flip),
      .i_sweep_walk     (sweep_walk),
      .i_check_sweep    (sweep),
      .i_check_spread   (sweep_spread),
      .i_check_select   (sweep_select),
      .i_check_inject   (sweep_inject),
      .i_check_flip     (sweep_flip),
      .i_check_walk     (sweep_walk),
      .i_sweep_hold     (sweep_hold),
      .i_check_hold     (sweep_hold),
      .o_select         (three_select),
      .o_select_check   (three_select_check),
      .o_gate_inject    (three_gate_inject),
      .o_gate_check     (three_gate_check),
      .o_stop_check     (three_stop_check),
      .o_repair_hold    (three_repair_hold),
      .o_wdt_enable     (three_wdt_enable),
      .o_wdt_min        (three_wdt_min),
      .o_wdt_max        (three_wdt_max),
      .o_wdt_kick       (three_wdt_kick),
      .o_wdt_bad_kick   (three_wdt_bad_kick),
      .o_clkmon_enable  (three_clkmon_enable),
      .o_clkmon_window  (three_clkmon_window),
      .o_clkmon_low     (three_clkmon_low),
      .o_clkmon_high    (three_clkmon_high),
      .i_mode           (mode),
      .i_failstop       (failstop),
      .i_fence_open     (fence_open),
      .i_active_ckpt    (active_ckpt),
      .i_seq_state      (seq_state),
      .i_fault_count    (fault_count),
      .i_ckpt_words     (ckpt_words),
      .i_fcu_status     (fcu_status),
      .i_first_valid    (first_valid),
      .i_first_src      (first_src),
      .i_epoch_count    (epoch_count),
      .i_stall_cycles   (stall_cycles),
      .i_close_count    (close_count),
      .i_selftest_count (selftest_count),
      .i_recovery_count (recovery_count),
      .i_clkmon_count   (clkmon_count),
      .i_ref_in_reset   (ref_in_reset),
      .i_ref_known      (ref_known),
      .i_core_mask      (core_mask),
      .i_core_retired   (core_retired),
      .i_fwd_count      (fwd_count),
      .i_resync_count   (resync_count),
      .o_src_reg        (three_src_reg),
      .o_src_reg_ce     (three_src_reg_ce)
  );

  assign prdata  = use_three ? three_prdata : pair_prdata;
  assign pready  = use_three ? three_pready : pair_pready;
  assign pslverr = use_three ? three_pslverr : pair_pslverr;

  hwd_wdt u_wdt (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_ref_clk   (ref_clk),
      .i_ref_rst_n (ref_rst_n),
      .i_enable    (wdt_enable),
      .i_window_min(wdt_min),
      .i_window_max(wdt_max),
      .i_kick      (wdt_kick),
      .i_bad_kick  (wdt_bad_kick),
      .i_ref_quiet (ref_quiet),
      .o_src_wdt   (src_wdt)
  );

  hwd_clkmon u_clkmon (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ref_clk     (ref_clk),
      .i_ref_rst_n   (ref_rst_n),
      .i_enable      (clkmon_enable),
      .i_window      (clkmon_window),
      .i_low         (clkmon_low),
      .i_high        (clkmon_high),
      .o_count       (clkmon_count),
      .o_ref_in_reset(ref_in_reset),
      .o_ref_known   (ref_known),
      .o_ref_quiet   (ref_quiet),
      .o_src_clkmon  (src_clkmon),
      .o_src_ref_rst (src_ref_rst),
      .o_src_ref_stop(src_ref_stop)
  );

  // --------------------------------------------------------------------------
  // Checking
  // --------------------------------------------------------------------------
  int errors = 0;

  task automatic fail(string message);
    $display("FAIL %s", message);
    errors++;
    $fatal(1, "tb_regs: %s", message);
  endtask

  task automatic expect_equal(string what, longint unsigned seen, longint unsigned wanted);
    if (seen !== wanted) begin
      fail($sformatf("%s: read 0x%0h, expected 0x%0h", what, seen, wanted));
    end
  endtask

  function automatic bit noncode(tr_t pair);
    return pair.t == pair.f;
  endfunction

  // --------------------------------------------------------------------------
  // Register header
  // --------------------------------------------------------------------------
  // Every address, mask and reset value is read from the software header.
  // A function-like macro such as OFFSET(n) is stored as its base, with its
  // stride under the same name followed by "#STRIDE".
  longint unsigned header[string];

  function automatic bit is_digit(byte character);
    return character >= "0" && character <= "9";
  endfunction

  function automatic int hex_value(byte character);
    if (is_digit(character)) return character - "0";
    if (character >= "a" && character <= "f") return character - "a" + 10;
    if (character >= "A" && character <= "F") return character - "A" + 10;
    return -1;
  endfunction

  function automatic void scan_numbers(string text, ref longint unsigned numbers[$]);
    int position = 0;
    while (position < text.len()) begin
      if (text[position] == "0" && position + 1 < text.len() &&
          (text[position+1] == "x" || text[position+1] == "X")) begin
        longint unsigned value = 0;
        position += 2;
        while (position < text.len() && hex_value(
            text[position]
        ) >= 0) begin
          value = value * 16 + longint'(hex_value(text[position]));
          position++;
        end
        numbers.push_back(value);
      end else if (is_digit(text[position])) begin
        longint unsigned value = 0;
        while (position < text.len() && is_digit(
            text[position]
        )) begin
          value = value * 10 + longint'(text[position] - "0");
          position++;
        end
        numbers.push_back(value);
      end else begin
        position++;
      end
    end
  endfunction

  task automatic read_header(string path);
    int    file;
    string line;
    string name;
    string rest;
    int    split;
    longint unsigned numbers[$];

    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open register header %s", path));
    while (!$feof(
        file
    )) begin
      if ($fgets(line, file) == 0) break;
      if (line.len() < 9 || line.substr(0, 7) != "#define ") continue;
      split = 8;
      while (split < line.len() && line[split] != " " && line[split] != "(") split++;
      name = line.substr(8, split - 1);
      if (split < line.len() && line[split] == "(") begin
        while (split < line.len() && line[split] != ")") split++;
        split++;
      end
      rest = line.substr(split, line.len() - 1);
      numbers.delete();
      scan_numbers(rest, numbers);
      if (numbers.size() == 1) begin
        header[name] = numbers[0];
      end else if (numbers.size() == 2) begin
        header[name] = numbers[0];
        header[{name, "#STRIDE"}] = numbers[1];
      end
    end
    $fclose(file);
    if (header.num() < 100) fail($sformatf("only %0d values in %s", header.num(), path));
  endtask

  function automatic longint unsigned value_of(string name);
    if (!header.exists(name)) begin
      $display("FAIL header has no %s", name);
      $fatal(1, "tb_regs: header has no %s", name);
    end
    return header[name];
  endfunction

  function automatic logic [11:0] offset_of(string register_name, int index = -1);
    if (index < 0) return 12'(value_of({"HWD_", register_name, "_OFFSET"}));
    return 12'(value_of(
        {"HWD_", register_name, "_OFFSET"}
    ) + longint'(index) * value_of(
        {"HWD_", register_name, "_OFFSET#STRIDE"}
    ));
  endfunction

  function automatic logic [31:0] reset_of(string register_name, int index = -1);
    if (register_name == "FCU_REACT")
      return 32'(value_of($sformatf("HWD_FCU_REACT%0d_RESET", index)));
    return 32'(value_of({"HWD_", register_name, "_RESET"}));
  endfunction

  // Union of the register's field masks, or every bit when it has none
  function automatic logic [31:0] mask_of(string register_name);
    logic  [31:0] mask = '0;
    string        prefix = {"HWD_", register_name, "_"};
    bit           found = 1'b0;
    if (register_name == "FCU_REACT") begin
      for (int slot = 0; slot < 8; slot++) begin
        mask |= 32'(value_of("HWD_FCU_REACT_SRC_MASK") <<
                    (value_of("HWD_FCU_REACT_SRC_SHIFT") +
                     longint'(slot) * value_of("HWD_FCU_REACT_SRC_SHIFT#STRIDE")));
      end
      return mask;
    end
    foreach (header[name]) begin
      if (name.len() > prefix.len() + 5 && name.substr(
              0, prefix.len() - 1
          ) == prefix && name.substr(
              name.len() - 5, name.len() - 1
          ) == "_MASK") begin
        mask |= 32'(header[name]);
        found = 1'b1;
      end
    end
    return found ? mask : '1;
  endfunction

  function automatic logic [31:0] field(string register_name, string name, longint unsigned value);
    return 32'((value << value_of({"HWD_", register_name, "_", name, "_SHIFT"})) &
               value_of({"HWD_", register_name, "_", name, "_MASK"}));
  endfunction

  // --------------------------------------------------------------------------
  // Register list
  // --------------------------------------------------------------------------
  // Access classes as given in the register map. CFG and FCU mark the lock
  // that guards the register.
  typedef enum {
    RO,
    RW_CFG,
    RW_FCU,
    W1C,
    WO1,
    MIXED
  } access_e;

  typedef struct {
    string           name;
    int              index;
    access_e access;
  } register_t;

  register_t registers[$];

  function automatic void add(string name, access_e access, int count = 0);
    if (count == 0) begin
      registers.push_back('{name: name, index: -1, access : access});
    end else begin
      for (int index = 0; index < count; index++) begin
        registers.push_back('{name: name, index: index, access : access});
      end
    end
  endfunction

  function automatic void build_register_list();
    add("ID", RO);
    add("VERSION", RO);
    add("CTRL", MIXED);
    add("STATUS", RO);
    add("SKEW", RW_CFG);
    add("EPOCH_TIMER", RW_CFG);
    add("FAULT_POLICY", RW_CFG);
    add("CBUF_HW", RW_CFG);
    add("UNDO_HW", RW_CFG);
    add("SELFTEST_PERIOD", RW_CFG);
    add("LOCK", WO1);
    add("CONFIG", RO);
    add("CORE_STATUS", RO);
    add("REGION_BASE", RW_CFG, 8);
    add("REGION_LIMIT", RW_CFG, 8);
    add("REGION_EN", RW_CFG);
    add("FCU_REACT", RW_FCU, 8);
    add("FCU_INJECT_LO", RW_FCU);
    add("FCU_INJECT_HI", RW_FCU);
    add("FCU_STATUS_LO", W1C);
    add("FCU_STATUS_HI", W1C);
    add("FCU_FIRST", RO);
    add("EPOCH_COUNT", RO);
    add("STALL_CYCLES", RO);
    add("CLOSE_COUNT", RO, 5);
    add("SELFTEST_COUNT", RO);
    add("RECOVERY_COUNT", RO);
    add("RESYNC_COUNT", RO);
    add("WDT_CTRL", RW_CFG);
    add("WDT_WINDOW_MIN", RW_CFG);
    add("WDT_WINDOW_MAX", RW_CFG);
    add("CLKMON_CTRL", RW_CFG);
    add("CLKMON_WINDOW", RW_CFG);
    add("CLKMON_LOW", RW_CFG);
    add("CLKMON_HIGH", RW_CFG);
    add("CLKMON_COUNT", RO);
  endfunction

  function automatic string label(register_t item);
    if (item.index < 0) return item.name;
    return $sformatf("%s%0d", item.name, item.index);
  endfunction

  // --------------------------------------------------------------------------
  // APB driver
  // --------------------------------------------------------------------------
  localparam int REF_WAITS_MAX = 3;

  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output logic error);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= write ? strobe : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    // Wait states are allowed only in the reference window, while the core
    // domain does not yet know the reference state after its reset.
    for (int waits = 0; waits < REF_WAITS_MAX; waits++) begin
      if (pready === 1'b1 || address < 12'h180 || address > 12'h1BC) break;
      @(posedge clk);
    end
    if (pready !== 1'b1) fail($sformatf("PREADY low in the access phase at 0x%03h", address));
    read_data = prdata;
    error     = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_reg(logic [11:0] address, logic [31:0] data, bit want_error = 1'b0,
                           logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    logic        error;
    apb(1'b1, address, data, strobe, unused, error);
    if (error !== want_error) begin
      fail($sformatf(
           "write 0x%08h to 0x%03h: PSLVERR %b, expected %b", data, address, error, want_error));
    end
  endtask

  task automatic read_reg(logic [11:0] address, output logic [31:0] data,
                          input bit want_error = 1'b0);
    logic error;
    apb(1'b0, address, '0, 4'h0, data, error);
    if (error !== want_error) begin
      fail($sformatf("read of 0x%03h: PSLVERR %b, expected %b", address, error, want_error));
    end
  endtask

  task automatic check_reg(string what, logic [11:0] address, logic [31:0] wanted);
    logic [31:0] data;
    read_reg(address, data);
    expect_equal(what, data, wanted);
  endtask

  // --------------------------------------------------------------------------
  // Reset control
  // --------------------------------------------------------------------------
  // Resets change on the falling edge, away from the edge where the design
  // and its assertions sample them.
  task automatic core_reset(int cycles = 8);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic both_resets();
    rst_n     <= 1'b0;
    ref_rst_n <= 1'b0;
    repeat (3) @(posedge ref_clk);
    @(negedge ref_clk);
    ref_rst_n <= 1'b1;
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_ref_up();
    int cycles = 0;
    while (ref_in_reset !== 1'b0) begin
      @(posedge clk);
      cycles++;
      if (cycles > 1000) fail("reference domain never seen out of reset");
    end
  endtask

  task automatic ref_cycles(int count);
    repeat (count) @(posedge ref_clk);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_reset();
    logic [31:0] data;
    // First access in the cycle after the core reset ends
    check_reg("ID right after reset", offset_of("ID"), reset_of("ID"));
    wait_ref_up();
    foreach (registers[entry]) begin
      register_t item = registers[entry];
      read_reg(offset_of(item.name, item.index), data);
      expect_equal({"reset value of ", label(item)}, data, reset_of(item.name, item.index));
    end

    // Outputs carry the reset configuration
    expect_equal("o_skew", skew, value_of("HWD_SKEW_RESET"));
    expect_equal("o_epoch_timer", epoch_timer, value_of("HWD_EPOCH_TIMER_RESET"));
    expect_equal("o_fault_limit", fault_limit, value_of("HWD_FAULT_POLICY_RESET") & value_of(
                 "HWD_FAULT_POLICY_FAIL_COUNT_MASK"));
    expect_equal("o_clear_epochs", clear_epochs, (value_of("HWD_FAULT_POLICY_RESET") & value_of(
                 "HWD_FAULT_POLICY_CLEAR_EPOCHS_MASK")) >> value_of(
                 "HWD_FAULT_POLICY_CLEAR_EPOCHS_SHIFT"));
    expect_equal("o_hw_bursts", hw_bursts, value_of("HWD_CBUF_HW_RESET") & value_of(
                 "HWD_CBUF_HW_BURSTS_MASK"));
    expect_equal("o_hw_beats", hw_beats, (value_of("HWD_CBUF_HW_RESET") & value_of(
                 "HWD_CBUF_HW_BEATS_MASK")) >> value_of("HWD_CBUF_HW_BEATS_SHIFT"));
    expect_equal("o_undo_hw", undo_hw, value_of("HWD_UNDO_HW_RESET"));
    expect_equal("o_selftest_period", selftest_period, value_of("HWD_SELFTEST_PERIOD_RESET"));
    expect_equal("o_scrub_en", scrub_en, (value_of("HWD_CTRL_RESET") & value_of(
                 "HWD_CTRL_SCRUB_EN_MASK")) != 0);
    expect_equal("o_wdt_max", wdt_max, value_of("HWD_WDT_WINDOW_MAX_RESET"));
    expect_equal("o_clkmon_window", clkmon_window, value_of("HWD_CLKMON_WINDOW_RESET"));
    expect_equal("o_clkmon_low", clkmon_low, value_of("HWD_CLKMON_LOW_RESET"));
    expect_equal("o_clkmon_high", clkmon_high, value_of("HWD_CLKMON_HIGH_RESET"));
    for (int source = 0; source < NUM_SRC; source++) begin
      longint unsigned word = value_of($sformatf("HWD_FCU_REACT%0d_RESET", source / 8));
      longint unsigned shift = value_of(
          "HWD_FCU_REACT_SRC_SHIFT"
      ) + longint'(source % 8) * value_of(
          "HWD_FCU_REACT_SRC_SHIFT#STRIDE"
      );
      expect_equal($sformatf("o_react[%0d]", source), react[source], (word >> shift) & value_of(
                   "HWD_FCU_REACT_SRC_MASK"));
    end
    if (src_reg != TR_OK) fail("o_src_reg is not TR_OK after reset");
  endtask

  task automatic test_access();
    logic [31:0] data;
    logic [31:0] patterns[3] = '{32'hFFFF_FFFF, 32'hA5A5_5A5A, 32'h0000_0000};
    logic [11:0] unmapped[4] = '{12'h034, 12'h0A0, 12'h1B0, 12'hFFC};
    wait_ref_up();

    // RW registers take every field bit and nothing else
    foreach (registers[entry]) begin
      register_t item = registers[entry];
      logic [11:0] address = offset_of(item.name, item.index);
      if (item.access != RW_CFG && item.access != RW_FCU) continue;
      foreach (patterns[choice]) begin
        write_reg(address, patterns[choice]);
        read_reg(address, data);
        expect_equal({"read back of ", label(item)}, data, patterns[choice] & mask_of(item.name));
      end
    end

    // Outputs follow the fields
    write_reg(offset_of("SKEW"), field("SKEW", "SKEW", 3));
    write_reg(offset_of("REGION_BASE", 5), 32'h0ABC_DEF1);
    write_reg(offset_of("REGION_LIMIT", 2), 32'h0123_4567);
    write_reg(offset_of("REGION_EN"), 32'h0000_0024);
    write_reg(offset_of("FCU_INJECT_HI"), 32'h8000_0001);
    write_reg(offset_of("WDT_WINDOW_MIN"), 32'h0012_3456);
    write_reg(offset_of("CLKMON_WINDOW"), 32'h0000_BEEF);
    @(posedge clk);
    expect_equal("o_skew", skew, 3);
    expect_equal("o_region_base[5]", region_base[5], 28'hABC_DEF1);
    expect_equal("o_region_limit[2]", region_limit[2], 28'h123_4567);
    expect_equal("o_region_en", region_en, 8'h24);
    expect_equal("o_inject", inject, 64'h8000_0001_0000_0000);
    expect_equal("o_wdt_min", wdt_min, 24'h12_3456);
    expect_equal("o_clkmon_window", clkmon_window, 16'hBEEF);

    // Reaction codes 5 to 7 read back as written and act as fail-stop
    data = '0;
    for (int slot = 0; slot < 8; slot++) begin
      data |= 32'(slot << (value_of("HWD_FCU_REACT_SRC_SHIFT") +
                           longint'(slot) * value_of("HWD_FCU_REACT_SRC_SHIFT#STRIDE")));
    end
    write_reg(offset_of("FCU_REACT", 3), data);
    check_reg("FCU_REACT3", offset_of("FCU_REACT", 3), data);
    @(posedge clk);
    for (int slot = 0; slot < 8; slot++) begin
      expect_equal($sformatf("o_react[%0d]", 24 + slot), react[24+slot], slot > value_of(
                   "HWD_REACT_FAILSTOP") ? value_of("HWD_REACT_FAILSTOP") : slot);
    end

    // CTRL: W1S bits pulse once and read 0, the others read back
    fork
      write_reg(offset_of("CTRL"), field("CTRL", "CLOSE_REQ", 1) | field("CTRL", "SPLIT_REQ", 1));
      begin
        int pulses = 0;
        repeat (6) begin
          @(posedge clk);
          pulses += int'(sw_close);
        end
        expect_equal("o_sw_close pulses", pulses, 1);
      end
    join
    check_reg("CTRL after CLOSE_REQ", offset_of("CTRL"), field("CTRL", "SPLIT_REQ", 1));
    expect_equal("o_split_req", split_req, 1);
    expect_equal("o_scrub_en cleared", scrub_en, 0);
    fork
      write_reg(offset_of("CTRL"), field("CTRL", "SELFTEST_REQ", 1) | field("CTRL", "LOCK_SRC", 1
                ) | field("CTRL", "SCRUB_EN", 1));
      begin
        int pulses = 0;
        repeat (6) begin
          @(posedge clk);
          pulses += int'(selftest_req);
        end
        expect_equal("o_selftest_req pulses", pulses, 1);
      end
    join
    check_reg("CTRL after SELFTEST_REQ", offset_of("CTRL"), field("CTRL", "LOCK_SRC", 1) | field(
              "CTRL", "SCRUB_EN", 1));
    expect_equal("o_lock_src", lock_src, 1);

    // W1C: the written ones leave as a single pulse, reads show the status
    fcu_status = 64'h0123_4567_89AB_CDEF;
    check_reg("FCU_STATUS_LO", offset_of("FCU_STATUS_LO"), 32'h89AB_CDEF);
    check_reg("FCU_STATUS_HI", offset_of("FCU_STATUS_HI"), 32'h0123_4567);
    fork
      write_reg(offset_of("FCU_STATUS_HI"), 32'h8000_0010);
      begin
        int pulses = 0;
        repeat (6) begin
          @(posedge clk);
          if (status_clear != 0) begin
            pulses++;
            expect_equal("o_status_clear", status_clear, 64'h8000_0010_0000_0000);
          end
        end
        expect_equal("o_status_clear pulses", pulses, 1);
      end
    join

    // Watchdog kick register
    fork
      write_reg(offset_of("WDT_KICK"), 32'(value_of("HWD_WDT_KICK_KEY")));
      begin
        int kicks = 0;
        int bad = 0;
        repeat (6) begin
          @(posedge clk);
          kicks += int'(wdt_kick);
          bad += int'(wdt_bad_kick);
        end
        expect_equal("o_wdt_kick pulses", kicks, 1);
        expect_equal("o_wdt_bad_kick pulses", bad, 0);
      end
    join
    fork
      write_reg(offset_of("WDT_KICK"), 32'h0000_C0DF);
      begin
        int kicks = 0;
        int bad = 0;
        repeat (6) begin
          @(posedge clk);
          kicks += int'(wdt_kick);
          bad += int'(wdt_bad_kick);
        end
        expect_equal("o_wdt_kick pulses on a bad value", kicks, 0);
        expect_equal("o_wdt_bad_kick pulses", bad, 1);
      end
    join

    // RO registers refuse writes and keep their value
    foreach (registers[entry]) begin
      register_t item = registers[entry];
      logic [11:0] address = offset_of(item.name, item.index);
      logic [31:0] previous;
      if (item.access != RO) continue;
      read_reg(address, previous);
      write_reg(address, ~previous, 1'b1);
      check_reg({"after write to RO ", label(item)}, address, previous);
    end

    // Partial strobes are refused and change nothing
    write_reg(offset_of("EPOCH_TIMER"), 32'h0000_1234);
    write_reg(offset_of("EPOCH_TIMER"), 32'h0000_5678, 1'b1, 4'h3);
    write_reg(offset_of("EPOCH_TIMER"), 32'h0000_5678, 1'b1, 4'h0);
    check_reg("EPOCH_TIMER after partial strobe", offset_of("EPOCH_TIMER"), 32'h0000_1234);

    // Unmapped addresses refuse writes and reads
    foreach (unmapped[choice]) begin
      logic [31:0] unmapped_data;
      write_reg(unmapped[choice], 32'hFFFF_FFFF, 1'b1);
      read_reg(unmapped[choice], unmapped_data, 1'b1);
    end

    // Status fields sit where the header puts them
    for (int trial = 0; trial < 8; trial++) begin
      logic [31:0] wanted;
      mode = 1'($urandom);
      failstop = 1'($urandom);
      fence_open = 1'($urandom);
      active_ckpt = 1'($urandom);
      seq_state = 4'($urandom);
      fault_count = 3'($urandom);
      ckpt_words = 9'($urandom);
      wanted = field("STATUS", "MODE", mode) | field("STATUS", "FAILSTOP", failstop) |
          field("STATUS", "FENCE_OPEN", fence_open) | field("STATUS", "ACTIVE_CKPT", active_ckpt) |
          field("STATUS", "SEQ_STATE", seq_state) | field("STATUS", "FAULT_COUNT", fault_count) |
          field("STATUS", "CKPT_WORDS", ckpt_words);
      check_reg("STATUS", offset_of("STATUS"), wanted);

      first_valid = 1'($urandom);
      first_src   = 6'($urandom);
      check_reg("FCU_FIRST", offset_of("FCU_FIRST"), field("FCU_FIRST", "VALID", first_valid
                ) | field("FCU_FIRST", "SOURCE", first_src));

      epoch_count    = $urandom;
      stall_cycles   = $urandom;
      selftest_count = $urandom;
      recovery_count = $urandom;
      foreach (close_count[cause]) close_count[cause] = $urandom;
      check_reg("EPOCH_COUNT", offset_of("EPOCH_COUNT"), epoch_count);
      check_reg("STALL_CYCLES", offset_of("STALL_CYCLES"), stall_cycles);
      check_reg("SELFTEST_COUNT", offset_of("SELFTEST_COUNT"), selftest_count);
      check_reg("RECOVERY_COUNT", offset_of("RECOVERY_COUNT"), recovery_count);
      for (int cause = 0; cause < NUM_CLOSE_CAUSE; cause++) begin
        check_reg($sformatf("CLOSE_COUNT%0d", cause), offset_of("CLOSE_COUNT", cause),
                  close_count[cause]);
      end
    end
  endtask

  task automatic test_lock();
    logic [31:0] data;
    logic [31:0] previous;
    wait_ref_up();

    // LOCK.CFG freezes the configuration fields only
    write_reg(offset_of("LOCK"), field("LOCK", "CFG", 1));
    check_reg("LOCK", offset_of("LOCK"), field("LOCK", "CFG", 1));
    write_reg(offset_of("LOCK"), 32'h0000_0000);
    check_reg("LOCK after writing 0", offset_of("LOCK"), field("LOCK", "CFG", 1));
    foreach (registers[entry]) begin
      register_t item = registers[entry];
      logic [11:0] address = offset_of(item.name, item.index);
      if (item.access == RW_CFG) begin
        read_reg(address, previous);
        write_reg(address, ~previous, 1'b1);
        check_reg({"locked ", label(item)}, address, previous);
      end else if (item.access == RW_FCU) begin
        write_reg(address, 32'h1111_1111);
        check_reg({"open ", label(item)}, address, 32'h1111_1111 & mask_of(item.name));
      end
    end

    // CTRL refuses a change of SCRUB_EN but takes its open fields
    read_reg(offset_of("CTRL"), previous);
    write_reg(offset_of("CTRL"), previous ^ field("CTRL", "SCRUB_EN", 1), 1'b1);
    check_reg("CTRL after a refused write", offset_of("CTRL"), previous);
    write_reg(offset_of("CTRL"), previous | field("CTRL", "SPLIT_REQ", 1));
    check_reg("CTRL open field", offset_of("CTRL"), previous | field("CTRL", "SPLIT_REQ", 1));

    // LOCK.FCU then freezes reactions and injection
    write_reg(offset_of("LOCK"), field("LOCK", "FCU", 1));
    check_reg("LOCK both", offset_of("LOCK"), field("LOCK", "CFG", 1) | field("LOCK", "FCU", 1));
    foreach (registers[entry]) begin
      register_t item = registers[entry];
      logic [11:0] address = offset_of(item.name, item.index);
      if (item.access != RW_FCU) continue;
      read_reg(address, previous);
      write_reg(address, ~previous, 1'b1);
      check_reg({"locked ", label(item)}, address, previous);
    end

    // W1C and kick stay open under both locks
    write_reg(offset_of("FCU_STATUS_LO"), 32'h0000_0001);
    write_reg(offset_of("WDT_KICK"), 32'(value_of("HWD_WDT_KICK_KEY")));

    // Only a block reset clears the locks
    core_reset();
    check_reg("LOCK after reset", offset_of("LOCK"), reset_of("LOCK"));
    write_reg(offset_of("SKEW"), 32'h0000_0001);
    write_reg(offset_of("FCU_INJECT_LO"), 32'h0000_0001);
    read_reg(offset_of("SKEW"), data);
    expect_equal("SKEW after reset", data, 1);
  endtask

  // Register copy upsets
  // An upset inverts bits of one copy's next state for one clock edge, and a
  // stuck bit holds them inverted until it is cleared. Fields are numbered as
  // in hwd_regs_pkg, and the field widths come from there too.
  localparam int FIELDS = hwd_regs_pkg::NUM_FIELDS;
  localparam int FIELD_MAX_W = NUM_REGIONS * 28;
  localparam int F_SKEW = 1;
  localparam int F_EPOCH_TIMER = 2;
  localparam int F_REGION_LIMIT = 10;
  localparam int F_REACT = 12;
  localparam int F_INJECT = 13;
  localparam int F_WDT_MAX = 16;
  localparam int F_SELECT = 21;
  localparam int F_GATE = 22;

  typedef logic [1:0][FIELD_MAX_W-1:0] copy_mask_t;

  copy_mask_t       staged_mask  [FIELDS];
  logic       [1:0] staged_parity[FIELDS];
  copy_mask_t       upset_mask   [FIELDS];
  logic       [1:0] upset_parity [FIELDS];
  copy_mask_t       stuck_mask   [FIELDS];

  initial begin
    for (int field = 0; field < FIELDS; field++) begin
      staged_mask[field]   = '0;
      staged_parity[field] = '0;
      upset_mask[field]    = '0;
      upset_parity[field]  = '0;
      stuck_mask[field]    = '0;
    end
  end

  for (genvar field = 0; field < FIELDS; field++) begin : g_upset
    localparam int W = hwd_regs_pkg::FIELD_W[field];

    logic [1:0][W-1:0] mask = '0;
    logic [1:0]        parity_mask = '0;

    // Forces change on the falling edge, from a clocked block, so that a
    // release always hands the net back to the design's next state. The masks
    // are copied there, because the tasks change them on the rising edge.
    always @(negedge clk) begin
      for (int copy = 0; copy < 2; copy++) begin
        mask[copy] = upset_mask[field][copy][W-1:0] ^ stuck_mask[field][copy][W-1:0];
      end
      parity_mask = upset_parity[field];
      if (mask != '0)
        force u_regs.g_field[field].u_copies.copy_nxt =
            u_regs.g_field[field].u_copies.loaded ^ u_regs.g_field[field].u_copies.i_flip_nxt ^ mask;
      else release u_regs.g_field[field].u_copies.copy_nxt;
      if (parity_mask != '0)
        force u_regs.g_field[field].u_copies.parity_nxt =
            u_regs.g_field[field].u_copies.parity_r ^ parity_mask;
      else release u_regs.g_field[field].u_copies.parity_nxt;
    end
  end

  // Index -1 names the copy's parity bit
  task automatic stage(int copy, int field, int index);
    if (index < 0) staged_parity[field][copy] = ~staged_parity[field][copy];
    else staged_mask[field][copy][index] = ~staged_mask[field][copy][index];
  endtask

  task automatic clear_upsets();
    for (int field = 0; field < FIELDS; field++) begin
      staged_mask[field]   = '0;
      staged_parity[field] = '0;
      upset_mask[field]    = '0;
      upset_parity[field]  = '0;
    end
  endtask

  // Staged upsets land on one clock edge, the second after the call
  task automatic strike();
    @(posedge clk);
    upset_mask   = staged_mask;
    upset_parity = staged_parity;
    @(posedge clk);
    clear_upsets();
  endtask

  task automatic upset(int copy, int field, int index);
    stage(copy, field, index);
    strike();
  endtask

  // Reports are counted on the falling edge, away from the registers
  int ce_reports = 0;
  int reg_cycles = 0;

  always @(negedge clk) begin
    if (rst_n && noncode(src_reg_ce)) ce_reports++;
    if (rst_n && noncode(src_reg)) reg_cycles++;
  end

  // One correctable report and no error after an upset of one copy
  task automatic expect_repaired(string what, int ce_mark, int reg_mark);
    repeat (6) @(negedge clk);
    if (ce_reports != ce_mark + 1) begin
      fail($sformatf("%s: %0d REG_CE reports, expected 1", what, ce_reports - ce_mark));
    end
    if (reg_cycles != reg_mark) fail({what, ": REG raised"});
  endtask

  task automatic expect_unresolved(string what, int cycles);
    int ce_before;
    ce_before = ce_reports;
    repeat (3) @(negedge clk);
    repeat (cycles) begin
      @(negedge clk);
      if (!noncode(src_reg)) fail({what, ": REG not raised"});
    end
    if (ce_reports != ce_before) fail({what, ": reported as correctable"});
  endtask

  task automatic expect_quiet(string what);
    repeat (3) @(negedge clk);
    if (src_reg != TR_OK || src_reg_ce != TR_OK) fail({what, ": a register source is raised"});
  endtask

  // The upsets are struck once, one copy at a time, then in both copies, then
  // in a copy and its parity, and finally as a stuck bit.
  task automatic test_dstore();
    int ce_mark;
    int reg_mark;
    wait_ref_up();
    write_reg(offset_of("EPOCH_TIMER"), 32'h0000_0400);
    expect_quiet("agreeing copies");

    for (int copy = 0; copy < 2; copy++) begin
      ce_mark  = ce_reports;
      reg_mark = reg_cycles;
      upset(copy, F_EPOCH_TIMER, 5 + copy);
      expect_repaired($sformatf("EPOCH_TIMER bit %0d of copy %0d", 5 + copy, copy), ce_mark, reg_mark);
      expect_equal("o_epoch_timer after the repair", epoch_timer, 32'h0000_0400);
      check_reg("EPOCH_TIMER after the repair", offset_of("EPOCH_TIMER"), 32'h0000_0400);
      ce_mark  = ce_reports;
      reg_mark = reg_cycles;
      upset(copy, F_EPOCH_TIMER, -1);
      expect_repaired($sformatf("EPOCH_TIMER parity of copy %0d", copy), ce_mark, reg_mark);
    end

    stage(0, F_EPOCH_TIMER, 3);
    stage(1, F_EPOCH_TIMER, 9);
    strike();
    expect_unresolved("EPOCH_TIMER in both copies", 20);
    write_reg(offset_of("EPOCH_TIMER"), 32'h0000_0500);
    expect_quiet("EPOCH_TIMER written after both copies");
    expect_equal("o_epoch_timer after the write", epoch_timer, 32'h0000_0500);

    stage(1, F_EPOCH_TIMER, 12);
    stage(1, F_EPOCH_TIMER, -1);
    strike();
    expect_unresolved("EPOCH_TIMER copy 1 and its parity", 20);
    expect_equal("o_epoch_timer with copy 1 and its parity", epoch_timer, 32'h0000_0500);
    write_reg(offset_of("EPOCH_TIMER"), 32'h0000_0600);
    expect_quiet("EPOCH_TIMER written after copy 1 and its parity");

    // A stuck bit defeats the reload and is reported as an error
    @(negedge clk);
    stuck_mask[F_EPOCH_TIMER][1][7] = 1'b1;
    expect_unresolved("EPOCH_TIMER bit stuck in copy 1", 20);
    expect_equal("o_epoch_timer with a stuck bit in copy 1", epoch_timer, 32'h0000_0600);
    @(negedge clk);
    stuck_mask[F_EPOCH_TIMER][1][7] = 1'b0;
    expect_quiet("EPOCH_TIMER after the stuck bit was freed");
    if (reg_cycles == 0) fail("REG never seen");
  endtask

  // Locked fields of several kinds are repaired in place, and a difference
  // that parity cannot resolve stays until reset, since the lock refuses the
  // write that would end it.
  localparam logic [27:0] LIMIT_VALUE = 28'h0AB_CDEF;
  localparam logic [31:0] REACT_CODES = 32'h0432_1043;

  task automatic test_repair_locked();
    logic [31:0] data;
    int          ce_mark;
    int          reg_mark;
    wait_ref_up();
    write_reg(offset_of("SKEW"), 32'h2);
    write_reg(offset_of("EPOCH_TIMER"), 32'h0000_0777);
    write_reg(offset_of("REGION_LIMIT", 3), 32'(LIMIT_VALUE));
    write_reg(offset_of("FCU_REACT", 2), REACT_CODES);
    write_reg(offset_of("FCU_INJECT_HI"), 32'h0000_0001);
    write_reg(offset_of("WDT_WINDOW_MAX"), 32'h0000_1234);
    write_reg(offset_of("LOCK"), field("LOCK", "CFG", 1) | field("LOCK", "FCU", 1));
    expect_quiet("locked configuration");

    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    upset(1, F_SKEW, 1);
    expect_repaired("SKEW copy 1", ce_mark, reg_mark);
    expect_equal("o_skew", skew, 2);

    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    upset(0, F_SKEW, 1);
    expect_repaired("SKEW copy 0", ce_mark, reg_mark);
    expect_equal("o_skew", skew, 2);

    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    upset(0, F_REGION_LIMIT, 3 * 28 + 17);
    expect_repaired("REGION_LIMIT 3 copy 0", ce_mark, reg_mark);
    expect_equal("o_region_limit[3]", region_limit[3], LIMIT_VALUE);

    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    upset(0, F_REACT, 3 * 20 + 2);
    expect_repaired("FCU_REACT source 20 copy 0", ce_mark, reg_mark);
    for (int source = 16; source < 24; source++) begin
      logic [2:0] code;
      code = 3'(REACT_CODES >> (4 * (source - 16)));
      expect_equal($sformatf("o_react[%0d]", source), react[source], code);
      expect_equal($sformatf("select %0d", source), select[source], code);
      expect_equal($sformatf("stop check %0d", source), stop_check[source], code[2]);
    end

    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    upset(1, F_REACT, 3 * 18);
    expect_repaired("FCU_REACT source 18 copy 1", ce_mark, reg_mark);
    expect_equal("stop check 18", stop_check[18], REACT_CODES[4*2+2]);

    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    upset(1, F_INJECT, 32);
    expect_repaired("FCU_INJECT source 32 copy 1", ce_mark, reg_mark);
    expect_equal("o_inject", inject, 64'h1_0000_0000);

    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    upset(0, F_WDT_MAX, 23);
    expect_repaired("WDT_WINDOW_MAX copy 0", ce_mark, reg_mark);
    expect_equal("o_wdt_max", wdt_max, 24'h00_1234);

    stage(0, F_EPOCH_TIMER, 0);
    stage(1, F_EPOCH_TIMER, 31);
    strike();
    expect_unresolved("locked EPOCH_TIMER in both copies", 10);
    write_reg(offset_of("EPOCH_TIMER"), 32'h0000_0777, 1'b1);
    expect_unresolved("locked EPOCH_TIMER after a refused write", 50);
    read_reg(offset_of("EPOCH_TIMER"), data);
    core_reset();
    wait_ref_up();
    expect_quiet("after the block reset");
    check_reg("EPOCH_TIMER after the block reset", offset_of("EPOCH_TIMER"),
              reset_of("EPOCH_TIMER"));
  endtask

  // Select copies
  // The fault unit's select and gate lines carry the configuration outside
  // the sweep, the sweep drive in its code and spread parts, and in the walk
  // part the codes under each flip mask and the flipped injection of the
  // walked source. The reactions, injections and double storage stay put.
  localparam logic [31:0] SWEEP_CODES = 32'h7654_3210;
  localparam logic [31:0] SWEEP_INJECT = 32'h0000_0005;

  task automatic expect_lines(string what, logic [SELECT_W-1:0] flip, logic [NUM_SRC-1:0] walk);
    for (int source = 0; source < 8; source++) begin
      logic [SELECT_W-1:0] code;
      code = SELECT_W'(SWEEP_CODES >> (4 * source));
      expect_equal($sformatf("%s: select %0d", what, source), select[source], code ^ flip);
      expect_equal($sformatf("%s: select check %0d", what, source), select_check[source], code ^ flip);
      expect_equal($sformatf("%s: o_react[%0d]", what, source), react[source], (code > 3'd4) ? 3'd4 : code);
      expect_equal($sformatf("%s: stop check %0d", what, source), stop_check[source], code[2]);
    end
    expect_equal({what, ": gate injection"}, gate_inject, {32'h0, SWEEP_INJECT} ^ walk);
    expect_equal({what, ": gate check"}, gate_check, {32'h0, SWEEP_INJECT} ^ walk);
    expect_equal({what, ": o_inject"}, inject, {32'h0, SWEEP_INJECT});
    if (src_reg != TR_OK) fail({what, ": o_src_reg raised"});
  endtask

  task automatic test_sweep_copies();
    logic [SELECT_W-1:0] masks[3];
    masks = '{3'b011, 3'b100, 3'b111};
    wait_ref_up();
    write_reg(offset_of("FCU_REACT", 0), SWEEP_CODES);
    write_reg(offset_of("FCU_INJECT_LO"), SWEEP_INJECT);
    repeat (2) @(posedge clk);
    @(negedge clk);
    expect_lines("configuration", '0, '0);

    // Walk part, one cycle from each request
    foreach (masks[index]) begin
      sweep_flip = masks[index];
      sweep_walk = NUM_SRC'(1) << (2 * index);
      @(negedge clk);
      sweep_flip = '0;
      sweep_walk = '0;
      expect_lines($sformatf("flip mask %b", masks[index]), masks[index], NUM_SRC'(1) << (2 * index));
      @(negedge clk);
      expect_lines("after the walk", '0, '0);
    end

    // Code and spread parts replace the copies
    sweep        = 1'b1;
    sweep_select = 3'd6;
    sweep_inject = NUM_SRC'(1) << 40;
    #1;
    for (int source = 0; source < NUM_SRC; source++) begin
      expect_equal($sformatf("code part: select %0d", source), select[source], 3'd6 ^ sweep_key(source));
      expect_equal($sformatf("code part: select check %0d", source), select_check[source],
                   3'd6 ^ sweep_key(source));
    end
    expect_equal("code part: gate injection", gate_inject, NUM_SRC'(1) << 40);
    expect_equal("code part: gate check", gate_check, NUM_SRC'(1) << 40);
    sweep_spread = 1'b1;
    #1;
    for (int source = 0; source < NUM_SRC; source++) begin
      expect_equal($sformatf("spread part: select %0d", source), select[source], source % 5);
      expect_equal($sformatf("spread part: select check %0d", source), select_check[source], source % 5);
    end
    sweep        = 1'b0;
    sweep_spread = 1'b0;
    sweep_select = '0;
    sweep_inject = '0;
    @(negedge clk);
    expect_lines("after the sweep", '0, '0);
  endtask

  // Select and injection copies are repaired like the stored fields, also
  // when the upset lands on the edge that applies a walk mask.
  task automatic test_repair_sweep();
    int ce_mark;
    int reg_mark;
    wait_ref_up();
    write_reg(offset_of("FCU_REACT", 0), SWEEP_CODES);
    write_reg(offset_of("FCU_INJECT_LO"), SWEEP_INJECT);
    expect_quiet("sweep configuration");

    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    upset(0, F_SELECT, 3 * 2 + 1);
    expect_repaired("select copy of source 2", ce_mark, reg_mark);
    expect_lines("after the select repair", '0, '0);

    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    upset(1, F_SELECT, 3 * 6 + 2);
    expect_repaired("check copy of source 6", ce_mark, reg_mark);
    expect_lines("after the check repair", '0, '0);

    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    upset(1, F_GATE, 0);
    expect_repaired("injection check copy of source 0", ce_mark, reg_mark);
    expect_lines("after the injection repair", '0, '0);

    // Upset on the edge that applies a walk mask, which is removed on the
    // next edge
    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    stage(1, F_SELECT, 3 * 4);
    stage(0, F_GATE, 5);
    @(posedge clk);
    upset_mask   = staged_mask;
    upset_parity = staged_parity;
    @(negedge clk);
    sweep_flip = 3'b111;
    sweep_walk = NUM_SRC'(1) << 2;
    @(posedge clk);
    clear_upsets();
    @(negedge clk);
    sweep_flip = '0;
    sweep_walk = '0;
    repeat (6) @(negedge clk);
    if (ce_reports != ce_mark + 1) fail($sformatf("%0d REG_CE reports in the walk", ce_reports - ce_mark));
    if (reg_cycles != reg_mark) fail("REG raised in the walk");
    expect_lines("after the walk repair", '0, '0);

    stage(0, F_SELECT, 3 * 5);
    stage(0, F_SELECT, -1);
    strike();
    expect_unresolved("select copy and its parity", 10);
    write_reg(offset_of("FCU_REACT", 0), SWEEP_CODES);
    expect_quiet("FCU_REACT written after the select copy and its parity");
    expect_lines("after the select write", '0, '0);
  endtask

  // Lines in the repair cycle
  // The select, check and gate lines come straight from the copies, so an
  // upset shows on its line for the one cycle before the reload. The repair
  // hold-off pair is raised in the next cycle, when the fault unit sees the
  // checks of the disturbed cycle, and only then. One case lands on the edge
  // that applies a walk mask.
  localparam tr_t HOLD_OFF = '{t: 1'b0, f: 1'b1};
  localparam tr_t HOLD_ON = '{t: 1'b1, f: 1'b0};

  function automatic int line_differences(logic [SELECT_W-1:0] flip, logic [NUM_SRC-1:0] walk);
    int count;
    count = 0;
    for (int source = 0; source < NUM_SRC; source++) begin
      logic [SELECT_W-1:0] code;
      code = (source < 8) ? SELECT_W'(SWEEP_CODES >> (4 * source)) : SELECT_W'(react[source]);
      count += $countones(select[source] ^ code ^ flip);
      count += $countones(select_check[source] ^ code ^ flip);
    end
    count += $countones(gate_inject ^ {32'h0, SWEEP_INJECT} ^ walk);
    count += $countones(gate_check ^ {32'h0, SWEEP_INJECT} ^ walk);
    return count;
  endfunction

  task automatic expect_hold(string what, tr_t wanted);
    if (repair_hold != wanted) begin
      fail($sformatf("%s: repair hold-off %b%b, expected %b%b", what, repair_hold.t, repair_hold.f,
                     wanted.t, wanted.f));
    end
  endtask

  task automatic expect_line_repair(string what, int copy, int field, int index);
    int ce_mark;
    int reg_mark;
    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    stage(copy, field, index);
    @(posedge clk);
    upset_mask   = staged_mask;
    upset_parity = staged_parity;
    @(posedge clk);
    clear_upsets();
    @(negedge clk);
    if (line_differences('0, '0) != 1) begin
      fail($sformatf("%s: %0d line bits off the configuration in the repair cycle, expected 1",
                     what, line_differences('0, '0)));
    end
    expect_hold({what, ", repair cycle"}, HOLD_OFF);
    @(negedge clk);
    expect_lines({what, ", after the reload"}, '0, '0);
    expect_hold({what, ", after the reload"}, HOLD_ON);
    repeat (2) begin
      @(negedge clk);
      expect_lines(what, '0, '0);
      expect_hold(what, HOLD_OFF);
    end
    expect_repaired(what, ce_mark, reg_mark);
  endtask

  task automatic test_repair_lines();
    int ce_mark;
    int reg_mark;
    int holds;
    wait_ref_up();
    write_reg(offset_of("FCU_REACT", 0), SWEEP_CODES);
    write_reg(offset_of("FCU_INJECT_LO"), SWEEP_INJECT);
    expect_quiet("sweep configuration");
    expect_hold("sweep configuration", HOLD_OFF);

    expect_line_repair("select copy of source 3", 0, F_SELECT, 3 * 3 + 2);
    expect_line_repair("check copy of source 5", 1, F_SELECT, 3 * 5);
    expect_line_repair("injection copy of source 1", 0, F_GATE, 1);
    expect_line_repair("injection check copy of source 0", 1, F_GATE, 0);

    // A repair of a stored field other than the lines raises no hold-off
    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    upset(0, F_REACT, 3 * 2);
    repeat (4) begin
      @(negedge clk);
      expect_hold("FCU_REACT copy 0", HOLD_OFF);
    end
    expect_repaired("FCU_REACT copy 0", ce_mark, reg_mark);

    // Upset and walk mask on one edge
    ce_mark  = ce_reports;
    reg_mark = reg_cycles;
    stage(0, F_SELECT, 3 * 7 + 1);
    stage(1, F_GATE, 4);
    @(posedge clk);
    upset_mask   = staged_mask;
    upset_parity = staged_parity;
    @(negedge clk);
    sweep_flip = 3'b011;
    sweep_walk = NUM_SRC'(1) << 6;
    @(posedge clk);
    clear_upsets();
    @(negedge clk);
    sweep_flip = '0;
    sweep_walk = '0;
    if (line_differences(3'b011, NUM_SRC'(1) << 6) != 2) fail("walk step with upsets: upsets not on the lines");
    expect_hold("walk step with upsets", HOLD_OFF);
    @(negedge clk);
    expect_lines("after the walk step with upsets", '0, '0);
    expect_hold("after the walk step with upsets", HOLD_ON);
    repeat (2) begin
      @(negedge clk);
      expect_lines("after the walk step with upsets", '0, '0);
      expect_hold("after the walk step with upsets", HOLD_OFF);
    end
    expect_repaired("upsets in a walk step", ce_mark, reg_mark);

    // A reload that does not take is held off once, so that the stuck line
    // reaches the fault unit's check
    @(negedge clk);
    stuck_mask[F_GATE][0][2] = 1'b1;
    holds = 0;
    repeat (8) begin
      @(negedge clk);
      if (repair_hold == HOLD_ON) holds++;
      else expect_hold("injection copy stuck", HOLD_OFF);
    end
    if (holds != 1) fail($sformatf("injection copy stuck: %0d cycles of hold-off, expected 1", holds));
    if (gate_inject[2] == SWEEP_INJECT[2]) fail("injection copy stuck: line not stuck");
    stuck_mask[F_GATE][0][2] = 1'b0;
    repeat (4) @(negedge clk);
    expect_quiet("injection copy freed");

    // Hold-off test of the sweep
    sweep_hold = 1'b1;
    @(negedge clk);
    sweep_hold = 1'b0;
    expect_hold("sweep hold-off test", HOLD_ON);
    @(negedge clk);
    expect_hold("after the sweep hold-off test", HOLD_OFF);
  endtask

  // Watchdog windows in reference cycles. The margin covers the kick's
  // crossing into the reference domain and the alarm's way back.
  localparam int WDT_MIN = 100;
  localparam int WDT_MAX = 400;
  localparam int MARGIN = 12;

  task automatic wdt_setup();
    write_reg(offset_of("WDT_WINDOW_MIN"), WDT_MIN);
    write_reg(offset_of("WDT_WINDOW_MAX"), WDT_MAX);
    write_reg(offset_of("WDT_CTRL"), field("WDT_CTRL", "ENABLE", 1));
  endtask

  task automatic wdt_kick_reg();
    write_reg(offset_of("WDT_KICK"), 32'(value_of("HWD_WDT_KICK_KEY")));
  endtask

  task automatic expect_wdt_quiet(int cycles, string when);
    repeat (cycles) begin
      @(posedge ref_clk);
      if (src_wdt != TR_OK) fail({"watchdog alarm ", when});
    end
  endtask

  task automatic expect_wdt_alarm(int limit, string what);
    int waited = 0;
    while (!noncode(
        src_wdt
    )) begin
      @(posedge ref_clk);
      waited++;
      if (waited > limit) fail({"no watchdog alarm for ", what});
    end
  endtask

  task automatic wdt_rearm();
    write_reg(offset_of("WDT_CTRL"), 32'h0);
    ref_cycles(MARGIN);
    if (src_wdt != TR_OK) fail("watchdog alarm stays after disable");
    write_reg(offset_of("WDT_CTRL"), field("WDT_CTRL", "ENABLE", 1));
  endtask

  task automatic test_wdt();
    wait_ref_up();
    wdt_setup();

    // Kicks inside the window
    repeat (4) begin
      expect_wdt_quiet((WDT_MIN + WDT_MAX) / 2, "with good kicks");
      wdt_kick_reg();
    end
    expect_wdt_quiet(MARGIN, "after good kicks");

    // Early kick
    ref_cycles(WDT_MIN - 3 * MARGIN);
    wdt_kick_reg();
    expect_wdt_alarm(2 * MARGIN, "an early kick");

    // Late kick
    wdt_rearm();
    expect_wdt_quiet(WDT_MAX - MARGIN, "previous the window closes");
    expect_wdt_alarm(3 * MARGIN, "a missing kick");

    // Kick with a bad value
    wdt_rearm();
    ref_cycles(WDT_MIN + MARGIN);
    wdt_kick_reg();
    expect_wdt_quiet(MARGIN, "after a good kick");
    write_reg(offset_of("WDT_KICK"), 32'h0000_DEC0);
    expect_wdt_alarm(2 * MARGIN, "a bad kick value");

    // Disabled, nothing happens
    write_reg(offset_of("WDT_CTRL"), 32'h0);
    ref_cycles(MARGIN);
    expect_wdt_quiet(WDT_MAX + 2 * MARGIN, "while disabled");

    // A counter copy held at one value disagrees with the other
    wdt_setup();
    ref_cycles(MARGIN);
    @(negedge ref_clk);
    force u_wdt.g_copy[1].count_r = '1;
    expect_wdt_alarm(MARGIN, "counter copies that differ");
    @(negedge ref_clk);
    release u_wdt.g_copy[1].count_r;
  endtask

  // Core cycles per window follow from the two clock periods.
  function automatic int expected_count(int window, int half_ps);
    return (window * 2 * REF_HALF_PS) / (2 * half_ps);
  endfunction

  task automatic clkmon_check(int half_ps, bit want_alarm);
    int          window = int'(value_of("HWD_CLKMON_WINDOW_RESET"));
    int          wanted = expected_count(window, half_ps);
    logic [31:0] data;
    core_half_ps = half_ps;

    // Two windows to settle, then a third is checked
    ref_cycles(2 * window + MARGIN);
    if (noncode(src_clkmon) != want_alarm) begin
      fail($sformatf(
           "clock monitor alarm %b at %0d core cycles a window", noncode(src_clkmon), wanted));
    end
    read_reg(offset_of("CLKMON_COUNT"), data);
    if (int'(data) < wanted - 3 || int'(data) > wanted + 3) begin
      fail($sformatf("CLKMON_COUNT %0d, expected %0d", data, wanted));
    end
    repeat (window) begin
      @(posedge ref_clk);
      if (noncode(src_clkmon) != want_alarm) fail("clock monitor alarm changed within a window");
    end
  endtask

  task automatic test_clkmon();
    int low = int'(value_of("HWD_CLKMON_LOW_RESET"));
    int high = int'(value_of("HWD_CLKMON_HIGH_RESET"));
    int window = int'(value_of("HWD_CLKMON_WINDOW_RESET"));
    wait_ref_up();
    if (expected_count(
            window, NOMINAL_HALF_PS
        ) < low || expected_count(
            window, NOMINAL_HALF_PS
        ) > high) begin
      fail("nominal clock ratio lies outside the default limits");
    end
    write_reg(offset_of("CLKMON_CTRL"), field("CLKMON_CTRL", "ENABLE", 1));
    clkmon_check(NOMINAL_HALF_PS, 1'b0);
    clkmon_check(1000, 1'b1);
    clkmon_check(1150, 1'b0);
    clkmon_check(1400, 1'b1);
    clkmon_check(NOMINAL_HALF_PS, 1'b0);

    // A window counter copy held at one value disagrees with the other
    @(negedge ref_clk);
    force u_clkmon.g_copy[1].window_count_r = '1;
    ref_cycles(4);
    if (!noncode(src_clkmon)) fail("no clock monitor alarm for counter copies that differ");
    @(negedge ref_clk);
    release u_clkmon.g_copy[1].window_count_r;

    // The copies come back into step when the monitor is armed again
    ref_cycles(4);
    if (!noncode(src_clkmon)) fail("clock monitor copies back in step without a new start");
    write_reg(offset_of("CLKMON_CTRL"), 32'h0);
    ref_cycles(4);
    write_reg(offset_of("CLKMON_CTRL"), field("CLKMON_CTRL", "ENABLE", 1));
    clkmon_check(NOMINAL_HALF_PS, 1'b0);

    // Disabled, a wrong clock raises nothing
    write_reg(offset_of("CLKMON_CTRL"), 32'h0);
    core_half_ps = 1000;
    ref_cycles(3 * window);
    if (noncode(src_clkmon)) fail("clock monitor alarm while disabled");
    core_half_ps = NOMINAL_HALF_PS;
  endtask

  task automatic test_refrst();
    logic [31:0] data;
    int          quiet;
    wait_ref_up();
    write_reg(offset_of("CLKMON_CTRL"), field("CLKMON_CTRL", "ENABLE", 1));
    wdt_setup();
    ref_cycles(WDT_MIN + MARGIN);
    wdt_kick_reg();
    ref_cycles(WDT_MIN);
    if (src_ref_rst != TR_OK) fail("REF_RST raised previous any reference reset");

    // Reference reset alone, while a kick is on its way
    fork
      wdt_kick_reg();
      begin
        @(negedge ref_clk);
        ref_rst_n <= 1'b0;
      end
    join
    ref_cycles(4);
    if (!noncode(src_ref_rst)) fail("REF_RST not raised during a reference reset");
    read_reg(offset_of("WDT_CTRL"), data, 1'b1);
    read_reg(offset_of("CLKMON_COUNT"), data, 1'b1);
    write_reg(offset_of("WDT_KICK"), 32'(value_of("HWD_WDT_KICK_KEY")), 1'b1);
    write_reg(offset_of("CLKMON_LOW"), 32'h0, 1'b1);
    check_reg("SKEW during a reference reset", offset_of("SKEW"), reset_of("SKEW"));
    ref_cycles(20);
    @(negedge ref_clk);
    ref_rst_n <= 1'b1;

    // Access in the first cycle that the core domain sees the domain back
    wait_ref_up();
    check_reg("WDT_WINDOW_MIN after reference reset", offset_of("WDT_WINDOW_MIN"), WDT_MIN);
    check_reg("WDT_WINDOW_MAX after reference reset", offset_of("WDT_WINDOW_MAX"), WDT_MAX);
    check_reg("CLKMON_LOW after reference reset", offset_of("CLKMON_LOW"), reset_of("CLKMON_LOW"));
    repeat (4) @(posedge clk);
    if (src_ref_rst != TR_OK) fail("REF_RST stays raised after the reference reset");

    // The reloaded window still applies: no kick gives the late alarm
    quiet = 0;
    while (!noncode(
        src_wdt
    )) begin
      @(posedge ref_clk);
      quiet++;
      if (quiet > WDT_MAX + 3 * MARGIN) fail("no watchdog alarm after the reference reset");
    end
    if (quiet < WDT_MAX - MARGIN) begin
      fail($sformatf(
           "watchdog alarm %0d reference cycles after the reset, window is %0d", quiet, WDT_MAX));
    end

    // Early kick also still caught
    wdt_rearm();
    ref_cycles(WDT_MIN / 2);
    wdt_kick_reg();
    expect_wdt_alarm(2 * MARGIN, "an early kick after the reference reset");

    // Clock monitor runs again with the master settings
    if (noncode(src_clkmon)) fail("clock monitor alarm after the reference reset");
    ref_cycles(2 * int'(value_of("HWD_CLKMON_WINDOW_RESET")) + MARGIN);
    if (noncode(src_clkmon)) fail("clock monitor alarm after the reference reset");
    read_reg(offset_of("CLKMON_COUNT"), data);
    if (data == 0) fail("CLKMON_COUNT not updated after the reference reset");
  endtask

  task automatic test_corerst();
    int cycles;
    wait_ref_up();

    // Core reset in the access phase of a write: no response while the
    // reset lasts, then the cut-off access ends with PSLVERR
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= offset_of("SKEW");
    pwdata  <= field("SKEW", "SKEW", 3);
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (pready !== 1'b0) fail("PREADY high during a core reset");
    end
    @(negedge clk);
    rst_n <= 1'b1;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (pready !== 1'b1 && cycles < 4);
    if (pready !== 1'b1 || pslverr !== 1'b1) begin
      fail("access cut off by a core reset not ended with PSLVERR");
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    check_reg("SKEW after a write cut off by reset", offset_of("SKEW"), reset_of("SKEW"));
    wait_ref_up();
    wdt_setup();
    ref_cycles(WDT_MIN + MARGIN);
    wdt_kick_reg();

    // Core reset alone for longer than the window disarms the watchdog
    @(negedge clk);
    rst_n <= 1'b0;
    ref_cycles(WDT_MAX + 2 * MARGIN);
    @(negedge clk);
    rst_n <= 1'b1;
    // The core domain does not yet know the reference state, so the first
    // access to the reference window waits and then ends without error.
    begin
      logic [31:0] data;
      read_reg(offset_of("WDT_CTRL"), data, 1'b0);
    end
    check_reg("SKEW after core reset", offset_of("SKEW"), reset_of("SKEW"));
    check_reg("WDT_CTRL after core reset", offset_of("WDT_CTRL"), reset_of("WDT_CTRL"));
    expect_wdt_quiet(WDT_MAX + 2 * MARGIN, "after a core reset");
    if (src_ref_rst != TR_OK) fail("REF_RST raised by a core reset");

    // And it arms again from the restored registers
    wdt_setup();
    expect_wdt_quiet(WDT_MAX - MARGIN, "previous the window closes");
    expect_wdt_alarm(3 * MARGIN, "a missing kick after a core reset");
  endtask

  // Reference reset alone with the monitor running at the nominal clocks
  task automatic test_ref_reset_window();
    int          window = int'(value_of("HWD_CLKMON_WINDOW_RESET"));
    int          wanted = expected_count(window, NOMINAL_HALF_PS);
    logic [31:0] data;
    logic [31:0] last;
    int          windows;
    wait_ref_up();
    write_reg(offset_of("CLKMON_CTRL"), field("CLKMON_CTRL", "ENABLE", 1));
    ref_cycles(2 * window + MARGIN);
    if (noncode(src_clkmon)) fail("clock monitor alarm before the reference reset");

    @(negedge ref_clk);
    ref_rst_n <= 1'b0;
    ref_cycles(20);
    @(negedge ref_clk);
    ref_rst_n <= 1'b1;
    wait_ref_up();

    // Every complete window after the reset counts the nominal ratio
    last    = '0;
    windows = 0;
    repeat (4 * window) begin
      @(posedge ref_clk);
      if (noncode(src_clkmon)) fail("clock monitor alarm after a reference reset alone");
      if (clkmon_count != last[23:0]) begin
        last = 32'(clkmon_count);
        windows++;
        if (int'(last) < wanted - 1 || int'(last) > wanted + 1) begin
          fail($sformatf("window %0d after the reference reset counts %0d, expected %0d +/- 1",
                         windows, last, wanted));
        end
      end
    end
    if (windows == 0) fail("no window completed after the reference reset");
    read_reg(offset_of("CLKMON_COUNT"), data);
    if (int'(data) < wanted - 1 || int'(data) > wanted + 1) fail("CLKMON_COUNT out of range");
  endtask

  // An alarm that a core reset of 16 cycles or more ends stays gone
  localparam int RESET_LENGTHS[5] = '{16, 17, 19, 24, 36};

  task automatic core_reset_quiet(string what);
    repeat (300) begin
      @(posedge ref_clk);
      if (noncode(src_wdt)) fail({"watchdog alarm back after a core reset, ", what});
      if (noncode(src_clkmon)) fail({"clock monitor alarm back after a core reset, ", what});
    end
  endtask

  task automatic test_core_reset_alarm();
    foreach (RESET_LENGTHS[index]) begin
      int length = RESET_LENGTHS[index];
      wait_ref_up();
      write_reg(offset_of("WDT_WINDOW_MAX"), 30);
      write_reg(offset_of("WDT_CTRL"), field("WDT_CTRL", "ENABLE", 1));
      expect_wdt_alarm(4 * MARGIN, "a missing kick before a core reset");
      ref_cycles(index);
      core_reset(length);
      core_reset_quiet($sformatf("watchdog, %0d cycles", length));

      wait_ref_up();
      write_reg(offset_of("CLKMON_WINDOW"), 40);
      write_reg(offset_of("CLKMON_LOW"), 10);
      write_reg(offset_of("CLKMON_HIGH"), 20);
      write_reg(offset_of("CLKMON_CTRL"), field("CLKMON_CTRL", "ENABLE", 1));
      while (!noncode(src_clkmon)) @(posedge ref_clk);
      ref_cycles(index);
      core_reset(length);
      core_reset_quiet($sformatf("clock monitor, %0d cycles", length));
    end
  endtask

  // Crossing latencies, printed for the register chapter and held to it
  localparam int SETTINGS_BOUND = 16;
  localparam int COUNT_LAG_BOUND = 8;
  localparam int RAISE_BOUND = 16;

  task automatic test_ref_latency();
    int worst_clear = 0;
    int worst_lag = 0;
    int worst_raise = 0;
    int least_raise = 1 << 30;
    int cycles;
    wait_ref_up();
    write_reg(offset_of("WDT_WINDOW_MAX"), 30);
    for (int round = 0; round < 24; round++) begin
      write_reg(offset_of("WDT_CTRL"), field("WDT_CTRL", "ENABLE", 1));
      while (!u_wdt.g_copy[0].alarm_r) @(posedge clk);
      cycles = 0;
      while (!noncode(src_wdt)) begin
        @(posedge clk);
        cycles++;
      end
      if (cycles > worst_raise) worst_raise = cycles;
      if (cycles < least_raise) least_raise = cycles;
      repeat (round % 9) @(posedge clk);
      write_reg(offset_of("WDT_CTRL"), 32'h0);
      cycles = 0;
      while (noncode(src_wdt)) begin
        @(posedge ref_clk);
        cycles++;
        if (cycles > 4 * SETTINGS_BOUND) fail("watchdog alarm stays after disable");
      end
      if (cycles > worst_clear) worst_clear = cycles;
      ref_cycles(MARGIN);
    end

    // CLKMON_COUNT after the end of each window
    write_reg(offset_of("CLKMON_CTRL"), field("CLKMON_CTRL", "ENABLE", 1));
    ref_cycles(2 * int'(value_of("HWD_CLKMON_WINDOW_RESET")));
    for (int round = 0; round < 8; round++) begin
      logic [23:0] previous = u_clkmon.count[0];
      while (u_clkmon.count[0] == previous) @(posedge ref_clk);
      cycles = 0;
      while (clkmon_count != u_clkmon.count[0]) begin
        @(posedge ref_clk);
        cycles++;
      end
      if (cycles > worst_lag) worst_lag = cycles;
    end

    $display("latency: watchdog alarm raised %0d to %0d core cycles after the alarm register",
             least_raise, worst_raise);
    $display("latency: watchdog alarm gone %0d reference cycles after the disabling write",
             worst_clear);
    $display("latency: CLKMON_COUNT follows the window end within %0d reference cycles",
             worst_lag);
    if (worst_clear > SETTINGS_BOUND) fail("watchdog alarm outlives the settings bound");
    if (worst_lag > COUNT_LAG_BOUND) fail("CLKMON_COUNT lags more than its bound");
    if (worst_raise > RAISE_BOUND) fail("watchdog alarm later than its bound");
  endtask

  task automatic test_refstop();
    int cycles;
    wait_ref_up();
    repeat (200) begin
      @(posedge clk);
      if (src_ref_stop != TR_OK) fail("REF_STOP raised with a running reference clock");
    end

    // Stop the reference clock just after a rising edge
    @(posedge ref_clk);
    ref_running = 1'b0;
    cycles = 0;
    while (!noncode(
        src_ref_stop
    )) begin
      @(posedge clk);
      cycles++;
      if (cycles > 100) fail("REF_STOP not raised with a stopped reference clock");
    end
    if (cycles < 64) fail($sformatf("REF_STOP after only %0d core cycles", cycles));
    if (src_ref_rst != TR_OK) fail("REF_RST raised by a stopped clock");

    // Clock back, source clears
    ref_running = 1'b1;
    ref_cycles(4);
    repeat (4) @(posedge clk);
    if (src_ref_stop != TR_OK) fail("REF_STOP stays raised after the clock restarts");

    // A reference reset alone is not taken as a stopped clock
    @(negedge ref_clk);
    ref_rst_n <= 1'b0;
    ref_cycles(30);
    if (src_ref_stop != TR_OK) fail("REF_STOP raised by a reference reset");
    @(negedge ref_clk);
    ref_rst_n <= 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Core configuration registers
  // --------------------------------------------------------------------------
  function automatic logic [31:0] core_status_of(logic [2:0] mask, logic [2:0] retired,
                                                  logic [2:0] counts[3]);
    logic [31:0] value;
    value = field("CORE_STATUS", "MASK", mask) | field("CORE_STATUS", "RETIRED", retired);
    for (int core = 0; core < 3; core++) begin
      value |= 32'((longint'(counts[core]) & value_of("HWD_CORE_STATUS_FWD_COUNT_MASK")) <<
                   (value_of("HWD_CORE_STATUS_FWD_COUNT_SHIFT") +
                    longint'(core) * value_of("HWD_CORE_STATUS_FWD_COUNT_SHIFT#STRIDE")));
    end
    return value;
  endfunction

  task automatic drive_core_status();
    core_mask    = 3'b010;
    core_retired = 3'b100;
    fwd_count[0] = 3'd1;
    fwd_count[1] = 3'd2;
    fwd_count[2] = 3'd7;
    resync_count = 32'hC0DE_0005;
  endtask

  // The pair build decodes the registers and reads 0 whatever the inputs
  task automatic test_cores_pair();
    logic [2:0] zero_counts[3] = '{3'd0, 3'd0, 3'd0};
    wait_ref_up();
    drive_core_status();
    check_reg("CONFIG", offset_of("CONFIG"), 32'(value_of("HWD_CONFIG_RESET")));
    expect_equal("CONFIG.CORES", value_of("HWD_CONFIG_RESET") & value_of("HWD_CONFIG_CORES_MASK"),
                 2);
    check_reg("CORE_STATUS", offset_of("CORE_STATUS"), core_status_of('0, '0, zero_counts));
    check_reg("RESYNC_COUNT", offset_of("RESYNC_COUNT"), 32'h0);
    write_reg(offset_of("CONFIG"), 32'h3, 1'b1);
    write_reg(offset_of("CORE_STATUS"), 32'hFFFF_FFFF, 1'b1);
    write_reg(offset_of("RESYNC_COUNT"), 32'hFFFF_FFFF, 1'b1);
    write_reg(offset_of("SKEW"), field("SKEW", "SKEW", 2));
    check_reg("SKEW", offset_of("SKEW"), field("SKEW", "SKEW", 2));
    expect_equal("o_skew", skew, 2);
    check_reg("FCU_REACT3", offset_of("FCU_REACT", 3), 32'(value_of("HWD_FCU_REACT3_RESET")));
  endtask

  task automatic test_cores_three();
    logic [ 2:0] counts[3] = '{3'd1, 3'd2, 3'd7};
    logic [31:0] word;
    use_three = 1'b1;
    wait_ref_up();

    // Reset values of the 3-core build
    check_reg("CONFIG", offset_of("CONFIG"), 32'(value_of("HWD_CONFIG_RESET_3CORE")));
    expect_equal("CONFIG.CORES", value_of("HWD_CONFIG_RESET_3CORE") & value_of(
                 "HWD_CONFIG_CORES_MASK"), 3);
    check_reg("CORE_STATUS at reset", offset_of("CORE_STATUS"), 32'(value_of(
              "HWD_CORE_STATUS_RESET")));
    check_reg("RESYNC_COUNT at reset", offset_of("RESYNC_COUNT"), 32'(value_of(
              "HWD_RESYNC_COUNT_RESET")));
    word = 32'(value_of("HWD_FCU_REACT3_RESET_3CORE"));
    check_reg("FCU_REACT3", offset_of("FCU_REACT", 3), word);
    for (int source = 24; source < 32; source++) begin
      expect_equal($sformatf("o_react[%0d]", source), three_react[source], source >= value_of(
                   "HWD_SRC_RETIRE0") && source < value_of("HWD_SRC_RETIRE0") + 3 ?
                   value_of("HWD_REACT_IRQ") : value_of("HWD_REACT_LOG"));
    end
    for (int source = 0; source < 24; source++) begin
      expect_equal($sformatf("o_react[%0d] as the pair build", source), three_react[source],
                   react[source]);
    end

    // Status fields
    drive_core_status();
    @(posedge clk);
    check_reg("CORE_STATUS", offset_of("CORE_STATUS"), core_status_of(3'b010, 3'b100, counts));
    check_reg("RESYNC_COUNT", offset_of("RESYNC_COUNT"), 32'hC0DE_0005);
    write_reg(offset_of("CONFIG"), 32'h2, 1'b1);
    write_reg(offset_of("CORE_STATUS"), 32'h0, 1'b1);
    write_reg(offset_of("RESYNC_COUNT"), 32'h0, 1'b1);
    check_reg("CONFIG after a write", offset_of("CONFIG"), 32'h3);
    check_reg("RESYNC_COUNT after a write", offset_of("RESYNC_COUNT"), 32'hC0DE_0005);

    // SKEW takes a write without an error and keeps 0
    for (int value = 0; value < 4; value++) begin
      write_reg(offset_of("SKEW"), field("SKEW", "SKEW", value));
      check_reg("SKEW", offset_of("SKEW"), 32'h0);
      expect_equal("o_skew", three_skew, 0);
    end

    // A locked SKEW still refuses the write
    write_reg(offset_of("LOCK"), field("LOCK", "CFG", 1));
    write_reg(offset_of("SKEW"), field("SKEW", "SKEW", 1), 1'b1);
    check_reg("locked SKEW", offset_of("SKEW"), 32'h0);
    if (three_src_reg != TR_OK) fail("o_src_reg raised in the 3-core block");
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    string test_name;
    string header_path;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset";
    if (!$value$plusargs("header=%s", header_path)) header_path = "include/hwd_dcls_regs.h";
    read_header(header_path);
    build_register_list();
    both_resets();

    case (test_name)
      "reset":   test_reset();
      "access":  test_access();
      "lock":    test_lock();
      "dstore":  test_dstore();
      "repair_locked": test_repair_locked();
      "repair_sweep": test_repair_sweep();
      "repair_lines": test_repair_lines();
      "wdt":     test_wdt();
      "clkmon":  test_clkmon();
      "refrst":  test_refrst();
      "corerst": test_corerst();
      "refstop": test_refstop();
      "ref_reset_window": test_ref_reset_window();
      "core_reset_alarm": test_core_reset_alarm();
      "ref_latency": test_ref_latency();
      "sweep_copies": test_sweep_copies();
      "cores_pair": test_cores_pair();
      "cores_three": test_cores_three();
      default:   fail({"unknown test ", test_name});
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("PASS");
    end
    $finish;
  end

  initial begin
    #(100ms);
    fail("timeout");
  end

endmodule

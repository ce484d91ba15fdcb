// ============================================================================
// hwd_regs_pkg.sv  Register addresses, fields and reset values
// ============================================================================

package hwd_regs_pkg;

  import hwd_pkg::*;

  // --------------------------------------------------------------------------
  // Field widths
  // --------------------------------------------------------------------------
  localparam int EPOCH_TIMER_W = 32;
  localparam int FAULT_LIMIT_W = 3;
  localparam int CLEAR_EPOCHS_W = 8;
  localparam int HW_BURSTS_W = 7;
  localparam int HW_BEATS_W = 10;
  localparam int UNDO_HW_W = 10;
  localparam int SELFTEST_PERIOD_W = 16;
  localparam int REGION_W = AXI_ADDR_W - REGION_GRAIN;
  localparam int REACT_W = 3;
  localparam int REACT_SLOT_W = 4;
  localparam int REACT_PER_REG = APB_DATA_W / REACT_SLOT_W;
  localparam int WDT_COUNT_W = 24;
  localparam int CLKMON_WINDOW_W = 16;
  localparam int CLKMON_COUNT_W = 24;
  localparam int COUNTER_W = 32;
  localparam int SEQ_STATE_W = 4;

  // --------------------------------------------------------------------------
  // Register addresses
  // --------------------------------------------------------------------------
  typedef logic [APB_ADDR_W-1:0] reg_addr_t;

  localparam reg_addr_t ADDR_ID = 12'h000;
  localparam reg_addr_t ADDR_VERSION = 12'h004;
  localparam reg_addr_t ADDR_CTRL = 12'h008;
  localparam reg_addr_t ADDR_STATUS = 12'h00C;
  localparam reg_addr_t ADDR_SKEW = 12'h010;
  localparam reg_addr_t ADDR_EPOCH_TIMER = 12'h014;
  localparam reg_addr_t ADDR_FAULT_POLICY = 12'h018;
  localparam reg_addr_t ADDR_CBUF_HW = 12'h01C;
  localparam reg_addr_t ADDR_UNDO_HW = 12'h020;
  localparam reg_addr_t ADDR_SELFTEST_PERIOD = 12'h024;
  localparam reg_addr_t ADDR_LOCK = 12'h028;
  localparam reg_addr_t ADDR_CONFIG = 12'h02C;
  localparam reg_addr_t ADDR_CORE_STATUS = 12'h030;
  localparam reg_addr_t ADDR_REGION_BASE = 12'h040;
  localparam reg_addr_t ADDR_REGION_LIMIT = 12'h060;
  localparam reg_addr_t ADDR_REGION_EN = 12'h080;
  localparam reg_addr_t ADDR_FCU_REACT = 12'h100;
  localparam reg_addr_t ADDR_FCU_INJECT_LO = 12'h120;
  localparam reg_addr_t ADDR_FCU_INJECT_HI = 12'h124;
  localparam reg_addr_t ADDR_FCU_STATUS_LO = 12'h128;
  localparam reg_addr_t ADDR_FCU_STATUS_HI = 12'h12C;
  localparam reg_addr_t ADDR_FCU_FIRST = 12'h130;
  localparam reg_addr_t ADDR_EPOCH_COUNT = 12'h140;
  localparam reg_addr_t ADDR_STALL_CYCLES = 12'h144;
  localparam reg_addr_t ADDR_CLOSE_COUNT = 12'h148;
  localparam reg_addr_t ADDR_SELFTEST_COUNT = 12'h15C;
  localparam reg_addr_t ADDR_RECOVERY_COUNT = 12'h160;
  localparam reg_addr_t ADDR_RESYNC_COUNT = 12'h164;
  localparam reg_addr_t ADDR_WDT_CTRL = 12'h180;
  localparam reg_addr_t ADDR_WDT_WINDOW_MIN = 12'h184;
  localparam reg_addr_t ADDR_WDT_WINDOW_MAX = 12'h188;
  localparam reg_addr_t ADDR_WDT_KICK = 12'h18C;
  localparam reg_addr_t ADDR_CLKMON_CTRL = 12'h190;
  localparam reg_addr_t ADDR_CLKMON_WINDOW = 12'h194;
  localparam reg_addr_t ADDR_CLKMON_LOW = 12'h198;
  localparam reg_addr_t ADDR_CLKMON_HIGH = 12'h19C;
  localparam reg_addr_t ADDR_CLKMON_COUNT = 12'h1A0;

  // Reference-domain window, accesses fail while that domain is in reset
  localparam reg_addr_t ADDR_REF_FIRST = 12'h180;
  localparam reg_addr_t ADDR_REF_LAST = 12'h1BC;

  // --------------------------------------------------------------------------
  // Fixed values and write keys
  // --------------------------------------------------------------------------
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4857_4443;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [APB_DATA_W-1:0] WDT_KICK_KEY = 32'h0000_C0DE;

  // CTRL bits
  localparam int CTRL_CLOSE_REQ = 0;
  localparam int CTRL_SCRUB_EN = 1;
  localparam int CTRL_SPLIT_REQ = 2;
  localparam int CTRL_LOCK_SRC = 3;
  localparam int CTRL_SELFTEST_REQ = 4;

  // LOCK bits
  localparam int LOCK_CFG = 0;
  localparam int LOCK_FCU = 1;

  // CORE_STATUS fields
  localparam int CORE_STATUS_MASK = 0;
  localparam int CORE_STATUS_RETIRED = 4;
  localparam int CORE_STATUS_COUNT = 8;
  localparam int CORE_STATUS_STRIDE = 4;
  localparam int FWD_COUNT_W = 3;

  // --------------------------------------------------------------------------
  // Safety fields, each stored twice
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                                 scrub_en;
    logic [SKEW_W-1:0]                    skew;
    logic [EPOCH_TIMER_W-1:0]             epoch_timer;
    logic [FAULT_LIMIT_W-1:0]             fault_limit;
    logic [CLEAR_EPOCHS_W-1:0]            clear_epochs;
    logic [HW_BURSTS_W-1:0]               hw_bursts;
    logic [HW_BEATS_W-1:0]                hw_beats;
    logic [UNDO_HW_W-1:0]                 undo_hw;
    logic [SELFTEST_PERIOD_W-1:0]         selftest_period;
    logic [NUM_REGIONS-1:0][REGION_W-1:0] region_base;
    logic [NUM_REGIONS-1:0][REGION_W-1:0] region_limit;
    logic [NUM_REGIONS-1:0]               region_en;
    logic [NUM_SRC-1:0][REACT_W-1:0]      react;
    logic [NUM_SRC-1:0]                   inject;
    logic                                 wdt_enable;
    logic [WDT_COUNT_W-1:0]               wdt_min;
    logic [WDT_COUNT_W-1:0]               wdt_max;
    logic                                 clkmon_enable;
    logic [CLKMON_WINDOW_W-1:0]           clkmon_window;
    logic [CLKMON_COUNT_W-1:0]            clkmon_low;
    logic [CLKMON_COUNT_W-1:0]            clkmon_high;
  } safe_cfg_t;

  // --------------------------------------------------------------------------
  // Stored fields
  // --------------------------------------------------------------------------
  // Fields of safe_cfg_t in declaration order, then the fault unit's select
  // and injection copies, which hold the reaction and injection fields again.
  localparam int NUM_CFG_FIELDS = 21;
  localparam int FIELD_REACT = 12;
  localparam int FIELD_INJECT = 13;
  localparam int FIELD_SELECT = 21;
  localparam int FIELD_GATE = 22;
  localparam int NUM_FIELDS = 23;

  typedef int field_table_t[NUM_FIELDS];

  localparam field_table_t FIELD_W = '{
      1,
      SKEW_W,
      EPOCH_TIMER_W,
      FAULT_LIMIT_W,
      CLEAR_EPOCHS_W,
      HW_BURSTS_W,
      HW_BEATS_W,
      UNDO_HW_W,
      SELFTEST_PERIOD_W,
      NUM_REGIONS * REGION_W,
      NUM_REGIONS * REGION_W,
      NUM_REGIONS,
      NUM_SRC * REACT_W,
      NUM_SRC,
      1,
      WDT_COUNT_W,
      WDT_COUNT_W,
      1,
      CLKMON_WINDOW_W,
      CLKMON_COUNT_W,
      CLKMON_COUNT_W,
      NUM_SRC * REACT_W,
      NUM_SRC
  };

  // Configuration field that a stored field reads and is written through
  function automatic int field_source(int field);
    case (field)
      FIELD_SELECT: return FIELD_REACT;
      FIELD_GATE: return FIELD_INJECT;
      default: return field;
    endcase
  endfunction

  // Lowest bit of a field in safe_cfg_t, whose first member is the highest
  function automatic int field_lsb(int field);
    int lsb;
    lsb = 0;
    for (int later = field_source(field) + 1; later < NUM_CFG_FIELDS; later++) begin
      lsb += FIELD_W[later];
    end
    return lsb;
  endfunction

  // --------------------------------------------------------------------------
  // Reset values
  // --------------------------------------------------------------------------
  localparam logic [REACT_W-1:0] R_LOG = REACT_W'(REACT_LOG);
  localparam logic [REACT_W-1:0] R_IRQ = REACT_W'(REACT_IRQ);
  localparam logic [REACT_W-1:0] R_NMI = REACT_W'(REACT_NMI);
  localparam logic [REACT_W-1:0] R_REC = REACT_W'(REACT_RECOVER);
  localparam logic [REACT_W-1:0] R_STOP = REACT_W'(REACT_FAILSTOP);

  typedef logic [NUM_SRC-1:0][REACT_W-1:0] react_table_t;

  // Sources 63 down to 0
  localparam react_table_t REACT_RESET = react_table_t'({
    {NUM_EXT_ALARM{R_IRQ}},
    {8{R_LOG}},
    R_REC,  // TCM_REQ
    R_LOG,  // REG_CE
    R_REC,  // TCM_RD
    R_STOP,  // REF_STOP
    R_IRQ,  // REF_RST
    R_STOP,  // CLKMON
    R_NMI,  // WDT
    R_STOP,  // REG
    R_IRQ,  // SYS_WERR
    R_STOP,  // REPLAY
    R_STOP,  // DRAIN
    R_STOP,  // PORT_CHK
    R_STOP,  // CBUF_UE
    R_LOG,  // CBUF_CE
    R_STOP,  // CKPT_UE
    R_LOG,  // CKPT_CE
    R_STOP,  // UNDO_UE
    R_REC,  // TCM_UE
    R_LOG,  // TCM_CE
    R_STOP,  // RSQ
    R_STOP,  // FENCE
    R_STOP,  // SELFTEST
    R_REC,  // CMP1
    R_REC  // CMP0
  });

  localparam safe_cfg_t SAFE_CFG_RESET = '{
      scrub_en: 1'b1,
      skew: '0,
      epoch_timer: 32'd20000,
      fault_limit: FAULT_LIMIT_W'(4),
      clear_epochs: CLEAR_EPOCHS_W'(100),
      hw_bursts: HW_BURSTS_W'(56),
      hw_beats: HW_BEATS_W'(384),
      undo_hw: UNDO_HW_W'(480),
      selftest_period: SELFTEST_PERIOD_W'(4096),
      region_base: '0,
      region_limit: '0,
      region_en: '0,
      react: REACT_RESET,
      inject: '0,
      wdt_enable: 1'b0,
      wdt_min: '0,
      wdt_max: '1,
      clkmon_enable: 1'b0,
      clkmon_window: CLKMON_WINDOW_W'(500),
      clkmon_low: CLKMON_COUNT_W'(4000),
      clkmon_high: CLKMON_COUNT_W'(4500)
  };

  // Sources 27 to 29 interrupt by default once three cores can retire one
  function automatic safe_cfg_t cfg_reset(int cores);
    safe_cfg_t value;
    value = SAFE_CFG_RESET;
    if (cores == MAX_CORES) begin
      for (int source = SRC_RETIRE0; source <= SRC_RETIRE2; source++) begin
        value.react[source] = R_IRQ;
      end
    end
    return value;
  endfunction

endpackage

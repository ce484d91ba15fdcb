// ============================================================================
// hwd_pkg.sv  Shared widths, types and constants
// ============================================================================

package hwd_pkg;

  // --------------------------------------------------------------------------
  // AXI4
  // --------------------------------------------------------------------------
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 64;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_MAX_BEATS = 16;
  localparam int AXI_MAX_READS = 8;
  localparam int AXI_MAX_WRITES = 8;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  // Manager-driven signals of one AXI4 port
  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  // Subordinate-driven signals of one AXI4 port
  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  localparam int AXI_AX_W = $bits(axi_ax_t);
  localparam int AXI_REQ_W = $bits(axi_req_t);
  localparam int AXI_RSP_W = $bits(axi_rsp_t);

  // --------------------------------------------------------------------------
  // SECDED
  // --------------------------------------------------------------------------
  localparam int ECC_DATA_W = 64;
  localparam int ECC_CHECK_W = 8;
  localparam int ECC_CODE_W = ECC_DATA_W + ECC_CHECK_W;

  // --------------------------------------------------------------------------
  // TCM
  // --------------------------------------------------------------------------
  localparam int TCM_WORDS = 16384;
  localparam int TCM_ADDR_W = 14;
  localparam int TCM_DATA_W = 64;
  localparam int TCM_STRB_W = TCM_DATA_W / 8;
  localparam int TCM_BANKS = 8;
  localparam int TCM_BANK_WORDS = 2048;
  localparam int TCM_BANK_ADDR_W = 11;
  localparam int TCM_HALF_BIT = TCM_ADDR_W - 1;
  localparam int UNDO_ENTRIES = 512;
  localparam int UNDO_PTR_W = 10;

  typedef struct packed {
    logic                  req;
    logic                  we;
    logic [TCM_ADDR_W-1:0] addr;
    logic [TCM_DATA_W-1:0] wdata;
    logic [TCM_STRB_W-1:0] wstrb;
  } tcm_req_t;

  typedef struct packed {
    logic                  ready;
    logic [TCM_DATA_W-1:0] rdata;
    logic                  err;
  } tcm_rsp_t;

  // Read data as it leaves the TCM banks, decoded per core
  typedef struct packed {
    logic                  valid;
    logic [ECC_CODE_W-1:0] code;
  } tcm_code_t;

  // --------------------------------------------------------------------------
  // Save and restore streams
  // --------------------------------------------------------------------------
  localparam int STATE_WORDS = 256;
  localparam int STATE_CNT_W = 9;

  typedef struct packed {
    logic        valid;
    logic [63:0] data;
    logic        last;
  } stream_t;

  // Restore words travel as code words, check bits above the data bits, and
  // are decoded in each core's own copy after the skew line.
  typedef struct packed {
    logic                  valid;
    logic [ECC_CODE_W-1:0] data;
    logic                  last;
  } rest_code_t;

  // --------------------------------------------------------------------------
  // Coprocessor port
  // --------------------------------------------------------------------------
  localparam int COP_OP_W = 8;
  localparam int COP_TAG_W = 3;
  localparam int COP_DATA_W = 64;

  typedef struct packed {
    logic [COP_OP_W-1:0]   op;
    logic [COP_TAG_W-1:0]  tag;
    logic [COP_DATA_W-1:0] src_a;
    logic [COP_DATA_W-1:0] src_b;
  } cop_req_t;

  typedef struct packed {
    logic [COP_TAG_W-1:0]  tag;
    logic [COP_DATA_W-1:0] data;
    logic                  err;
  } cop_rsp_t;

  // Signals that flow toward a coprocessor, from a core or from the block
  typedef struct packed {
    logic     valid;
    cop_req_t req;
    logic     rready;
  } cop_down_t;

  // Signals that flow back toward a core
  typedef struct packed {
    logic     ready;
    logic     rvalid;
    cop_rsp_t rsp;
  } cop_up_t;

  localparam int COP_REQ_W = $bits(cop_req_t);
  localparam int COP_RSP_W = $bits(cop_rsp_t);

  // --------------------------------------------------------------------------
  // Core interface
  // --------------------------------------------------------------------------
  localparam int NUM_CORES = 2;
  localparam int MAX_CORES = 3;
  localparam int NUM_IRQ = 64;
  localparam int SKEW_W = 2;
  localparam int MAX_SKEW = 3;

  // Every output of one core, as compared
  typedef struct packed {
    cop_down_t cop;
    axi_req_t  axi;
    tcm_req_t  tcm;
    logic      halted;
    stream_t   save;
    logic      rest_ready;
  } core_out_t;

  // Block-driven handshake bits that travel with the output vector
  typedef struct packed {
    cop_up_t cop;
    logic    aw_ready;
    logic w_ready;
    logic b_valid;
    logic ar_ready;
    logic r_valid;
    logic tcm_ready;
    logic save_ready;
    logic rest_valid;
  } core_given_t;

  // Every input of one core, as replicated through the skew line
  typedef struct packed {
    axi_rsp_t           axi;
    logic               tcm_ready;
    tcm_code_t          tcm_code;
    logic [NUM_IRQ-1:0] irq;
    logic               dbg_req;
    logic               irq_hold;
    logic               halt_req;
    logic               resume;
    logic               rst_n;
    logic               save_req;
    logic               save_ready;
    rest_code_t         rest;
    logic               quiesce;
  } core_in_t;

  localparam int CORE_OUT_W = $bits(core_out_t);
  localparam int CORE_GIVEN_W = $bits(core_given_t);
  localparam int CMP_W = CORE_OUT_W + CORE_GIVEN_W;
  localparam int CORE_IN_W = $bits(core_in_t);

  // Input register, tree register, alarm register
  localparam int CMP_LAT = 3;

  // --------------------------------------------------------------------------
  // Compared transfers forwarded from the channel
  // --------------------------------------------------------------------------
  typedef struct packed {
    axi_ax_t ax;
    logic    par;
    logic    ni;
  } fwd_ax_t;

  typedef struct packed {
    axi_w_t                 w;
    logic [ECC_CHECK_W-1:0] check;
  } fwd_w_t;

  typedef struct packed {
    logic [63:0]            data;
    logic [ECC_CHECK_W-1:0] check;
    logic                   last;
  } fwd_save_t;

  localparam int CBUF_AW_CREDITS = 8;
  localparam int CBUF_W_CREDITS = 16;
  localparam int CBUF_AR_CREDITS = 8;

  // --------------------------------------------------------------------------
  // Commit buffer
  // --------------------------------------------------------------------------
  localparam int CBUF_BURSTS = 64;
  localparam int CBUF_BURST_W = 6;
  localparam int CBUF_BEATS = 512;
  localparam int CBUF_BEAT_W = 9;
  localparam int CBUF_WINDOWS = 8;
  localparam int NUM_REGIONS = 8;
  localparam int REGION_GRAIN = 12;

  // --------------------------------------------------------------------------
  // Two-rail signalling
  // --------------------------------------------------------------------------
  // A pair (t, f) is a code word when t != f. A non-code pair (00 or 11)
  // signals an error. Alarms are carried as pairs, never as single bits.
  typedef struct packed {
    logic t;
    logic f;
  } tr_t;

  localparam tr_t TR_OK = 2'b10;

  // --------------------------------------------------------------------------
  // Fault sources
  // --------------------------------------------------------------------------
  localparam int NUM_SRC = 64;
  localparam int SRC_W = 6;
  localparam int NUM_EXT_ALARM = 32;

  localparam int SRC_CMP0 = 0;
  localparam int SRC_CMP1 = 1;
  localparam int SRC_SELFTEST = 2;
  localparam int SRC_FENCE = 3;
  localparam int SRC_RSQ = 4;
  localparam int SRC_TCM_CE = 5;
  localparam int SRC_TCM_UE = 6;
  localparam int SRC_UNDO_UE = 7;
  localparam int SRC_CKPT_CE = 8;
  localparam int SRC_CKPT_UE = 9;
  localparam int SRC_CBUF_CE = 10;
  localparam int SRC_CBUF_UE = 11;
  localparam int SRC_PORT_CHK = 12;
  localparam int SRC_DRAIN = 13;
  localparam int SRC_REPLAY = 14;
  localparam int SRC_SYS_WERR = 15;
  localparam int SRC_REG = 16;
  localparam int SRC_WDT = 17;
  localparam int SRC_CLKMON = 18;
  localparam int SRC_REF_RST = 19;
  localparam int SRC_REF_STOP = 20;
  localparam int SRC_TCM_RD = 21;
  localparam int SRC_REG_CE = 22;
  localparam int SRC_TCM_REQ = 23;
  localparam int SRC_MINOR0 = 24;
  localparam int SRC_MINOR1 = 25;
  localparam int SRC_MINOR2 = 26;
  localparam int SRC_RETIRE0 = 27;
  localparam int SRC_RETIRE1 = 28;
  localparam int SRC_RETIRE2 = 29;
  localparam int SRC_EXT0 = 32;

  typedef enum logic [2:0] {
    REACT_LOG      = 3'd0,
    REACT_IRQ      = 3'd1,
    REACT_NMI      = 3'd2,
    REACT_RECOVER  = 3'd3,
    REACT_FAILSTOP = 3'd4
  } react_e;

  localparam int NUM_REACT = 5;

  // --------------------------------------------------------------------------
  // Epoch close causes
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CLOSE_TIMER  = 3'd0,
    CLOSE_CBUF   = 3'd1,
    CLOSE_UNDO   = 3'd2,
    CLOSE_SW     = 3'd3,
    CLOSE_NI     = 3'd4,
    CLOSE_RESYNC = 3'd5
  } close_cause_e;

  localparam int NUM_CLOSE_CAUSE = 5;

  // --------------------------------------------------------------------------
  // Sequencer states and sequences
  // --------------------------------------------------------------------------
  localparam int RSQ_STATE_W = 4;

  typedef enum logic [RSQ_STATE_W-1:0] {
    ST_RESET     = 4'd0,
    ST_FLUSH     = 4'd1,
    ST_HALT      = 4'd2,
    ST_RESTORE   = 4'd3,
    ST_QUIESCE   = 4'd4,
    ST_TEST      = 4'd5,
    ST_REOPEN    = 4'd6,
    ST_CAPTURE   = 4'd7,
    ST_COMMIT    = 4'd8,
    ST_RESUME    = 4'd9,
    ST_RUN       = 4'd10,
    ST_TEST_FAIL = 4'd11,
    ST_FAILSTOP  = 4'd12,
    ST_RELEASE   = 4'd13,
    ST_SPLIT     = 4'd14
  } rsq_state_e;

  typedef enum logic [2:0] {
    SEQ_START    = 3'd0,
    SEQ_CLOSE    = 3'd1,
    SEQ_SELFTEST = 3'd2,
    SEQ_RECOVER  = 3'd3,
    SEQ_EXIT     = 3'd4,
    SEQ_ENTER    = 3'd5,
    SEQ_RESYNC   = 3'd6
  } rsq_seq_e;

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // --------------------------------------------------------------------------
  // Checkpoint store sources
  // --------------------------------------------------------------------------
  localparam int SRC_CKPT_CTL = 30;
  localparam int SRC_CKPT_CAP = 31;

  // --------------------------------------------------------------------------
  // Forwarded control fields
  // --------------------------------------------------------------------------
  // Valids, given readies and the W last flag of a staged vector, compared
  // between the two system majorities with three cores
  typedef struct packed {
    logic aw_valid;
    logic aw_ready;
    logic w_valid;
    logic w_ready;
    logic w_last;
    logic ar_valid;
    logic ar_ready;
    logic save_valid;
    logic save_ready;
  } fwd_ctrl_t;

endpackage

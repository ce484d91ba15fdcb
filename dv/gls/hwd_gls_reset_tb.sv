// ============================================================================
// hwd_gls_reset_tb.sv  Reset from unknown state on the netlist
// ============================================================================

module hwd_gls_reset_tb;

  timeunit 1ps; timeprecision 1ps;

  import hwd_pkg::*;

  localparam int CORE_HALF_PS = 1176;
  localparam int REF_HALF_PS = 10000;
  localparam int RESET_CYCLES = 32;
  localparam int CHECK_CYCLES = 256;

  // --------------------------------------------------------------------------
  // Ports of the netlist
  // --------------------------------------------------------------------------
  logic i_clk;
  logic i_rst_n;
  logic i_ref_clk;
  logic i_ref_rst_n;
  logic i_c0_awvalid;
  logic o_c0_awready;
  logic [AXI_ID_W-1:0] i_c0_awid;
  logic [AXI_ADDR_W-1:0] i_c0_awaddr;
  logic [AXI_LEN_W-1:0] i_c0_awlen;
  logic [2:0] i_c0_awsize;
  logic [1:0] i_c0_awburst;
  logic i_c0_awlock;
  logic [3:0] i_c0_awcache;
  logic [2:0] i_c0_awprot;
  logic [3:0] i_c0_awqos;
  logic i_c0_wvalid;
  logic o_c0_wready;
  logic [AXI_DATA_W-1:0] i_c0_wdata;
  logic [AXI_STRB_W-1:0] i_c0_wstrb;
  logic i_c0_wlast;
  logic o_c0_bvalid;
  logic i_c0_bready;
  logic [AXI_ID_W-1:0] o_c0_bid;
  logic [1:0] o_c0_bresp;
  logic i_c0_arvalid;
  logic o_c0_arready;
  logic [AXI_ID_W-1:0] i_c0_arid;
  logic [AXI_ADDR_W-1:0] i_c0_araddr;
  logic [AXI_LEN_W-1:0] i_c0_arlen;
  logic [2:0] i_c0_arsize;
  logic [1:0] i_c0_arburst;
  logic i_c0_arlock;
  logic [3:0] i_c0_arcache;
  logic [2:0] i_c0_arprot;
  logic [3:0] i_c0_arqos;
  logic o_c0_rvalid;
  logic i_c0_rready;
  logic [AXI_ID_W-1:0] o_c0_rid;
  logic [AXI_DATA_W-1:0] o_c0_rdata;
  logic [1:0] o_c0_rresp;
  logic o_c0_rlast;
  logic i_c0_tcm_req;
  logic i_c0_tcm_we;
  logic [TCM_ADDR_W-1:0] i_c0_tcm_addr;
  logic [TCM_DATA_W-1:0] i_c0_tcm_wdata;
  logic [TCM_STRB_W-1:0] i_c0_tcm_wstrb;
  logic o_c0_tcm_ready;
  logic [TCM_DATA_W-1:0] o_c0_tcm_rdata;
  logic o_c0_tcm_err;
  logic [NUM_IRQ-1:0] i_c0_irq_in;
  logic [NUM_IRQ-1:0] o_c0_irq;
  logic i_c0_dbg_req_in;
  logic o_c0_dbg_req;
  logic o_c0_irq_hold;
  logic o_c0_halt_req;
  logic i_c0_halted;
  logic o_c0_resume;
  logic o_c0_rst_n;
  logic o_c0_save_req;
  logic i_c0_save_valid;
  logic o_c0_save_ready;
  logic [63:0] i_c0_save_data;
  logic i_c0_save_last;
  logic o_c0_rest_valid;
  logic i_c0_rest_ready;
  logic [63:0] o_c0_rest_data;
  logic o_c0_rest_last;
  logic i_c1_awvalid;
  logic o_c1_awready;
  logic [AXI_ID_W-1:0] i_c1_awid;
  logic [AXI_ADDR_W-1:0] i_c1_awaddr;
  logic [AXI_LEN_W-1:0] i_c1_awlen;
  logic [2:0] i_c1_awsize;
  logic [1:0] i_c1_awburst;
  logic i_c1_awlock;
  logic [3:0] i_c1_awcache;
  logic [2:0] i_c1_awprot;
  logic [3:0] i_c1_awqos;
  logic i_c1_wvalid;
  logic o_c1_wready;
  logic [AXI_DATA_W-1:0] i_c1_wdata;
  logic [AXI_STRB_W-1:0] i_c1_wstrb;
  logic i_c1_wlast;
  logic o_c1_bvalid;
  logic i_c1_bready;
  logic [AXI_ID_W-1:0] o_c1_bid;
  logic [1:0] o_c1_bresp;
  logic i_c1_arvalid;
  logic o_c1_arready;
  logic [AXI_ID_W-1:0] i_c1_arid;
  logic [AXI_ADDR_W-1:0] i_c1_araddr;
  logic [AXI_LEN_W-1:0] i_c1_arlen;
  logic [2:0] i_c1_arsize;
  logic [1:0] i_c1_arburst;
  logic i_c1_arlock;
  logic [3:0] i_c1_arcache;
  logic [2:0] i_c1_arprot;
  logic [3:0] i_c1_arqos;
  logic o_c1_rvalid;
  logic i_c1_rready;
  logic [AXI_ID_W-1:0] o_c1_rid;
  logic [AXI_DATA_W-1:0] o_c1_rdata;
  logic [1:0] o_c1_rresp;
  logic o_c1_rlast;
  logic i_c1_tcm_req;
  logic i_c1_tcm_we;
  logic [TCM_ADDR_W-1:0] i_c1_tcm_addr;
  logic [TCM_DATA_W-1:0] i_c1_tcm_wdata;
  logic [TCM_STRB_W-1:0] i_c1_tcm_wstrb;
  logic o_c1_tcm_ready;
  logic [TCM_DATA_W-1:0] o_c1_tcm_rdata;
  logic o_c1_tcm_err;
  logic [NUM_IRQ-1:0] i_c1_irq_in;
  logic [NUM_IRQ-1:0] o_c1_irq;
  logic i_c1_dbg_req_in;
  logic o_c1_dbg_req;
  logic o_c1_irq_hold;
  logic o_c1_halt_req;
  logic i_c1_halted;
  logic o_c1_resume;
  logic o_c1_rst_n;
  logic o_c1_save_req;
  logic i_c1_save_valid;
  logic o_c1_save_ready;
  logic [63:0] i_c1_save_data;
  logic i_c1_save_last;
  logic o_c1_rest_valid;
  logic i_c1_rest_ready;
  logic [63:0] o_c1_rest_data;
  logic o_c1_rest_last;
  logic i_c2_awvalid;
  logic o_c2_awready;
  logic [AXI_ID_W-1:0] i_c2_awid;
  logic [AXI_ADDR_W-1:0] i_c2_awaddr;
  logic [AXI_LEN_W-1:0] i_c2_awlen;
  logic [2:0] i_c2_awsize;
  logic [1:0] i_c2_awburst;
  logic i_c2_awlock;
  logic [3:0] i_c2_awcache;
  logic [2:0] i_c2_awprot;
  logic [3:0] i_c2_awqos;
  logic i_c2_wvalid;
  logic o_c2_wready;
  logic [AXI_DATA_W-1:0] i_c2_wdata;
  logic [AXI_STRB_W-1:0] i_c2_wstrb;
  logic i_c2_wlast;
  logic o_c2_bvalid;
  logic i_c2_bready;
  logic [AXI_ID_W-1:0] o_c2_bid;
  logic [1:0] o_c2_bresp;
  logic i_c2_arvalid;
  logic o_c2_arready;
  logic [AXI_ID_W-1:0] i_c2_arid;
  logic [AXI_ADDR_W-1:0] i_c2_araddr;
  logic [AXI_LEN_W-1:0] i_c2_arlen;
  logic [2:0] i_c2_arsize;
  logic [1:0] i_c2_arburst;
  logic i_c2_arlock;
  logic [3:0] i_c2_arcache;
  logic [2:0] i_c2_arprot;
  logic [3:0] i_c2_arqos;
  logic o_c2_rvalid;
  logic i_c2_rready;
  logic [AXI_ID_W-1:0] o_c2_rid;
  logic [AXI_DATA_W-1:0] o_c2_rdata;
  logic [1:0] o_c2_rresp;
  logic o_c2_rlast;
  logic i_c2_tcm_req;
  logic i_c2_tcm_we;
  logic [TCM_ADDR_W-1:0] i_c2_tcm_addr;
  logic [TCM_DATA_W-1:0] i_c2_tcm_wdata;
  logic [TCM_STRB_W-1:0] i_c2_tcm_wstrb;
  logic o_c2_tcm_ready;
  logic [TCM_DATA_W-1:0] o_c2_tcm_rdata;
  logic o_c2_tcm_err;
  logic [NUM_IRQ-1:0] i_c2_irq_in;
  logic [NUM_IRQ-1:0] o_c2_irq;
  logic i_c2_dbg_req_in;
  logic o_c2_dbg_req;
  logic o_c2_irq_hold;
  logic o_c2_halt_req;
  logic i_c2_halted;
  logic o_c2_resume;
  logic o_c2_rst_n;
  logic o_c2_save_req;
  logic i_c2_save_valid;
  logic o_c2_save_ready;
  logic [63:0] i_c2_save_data;
  logic i_c2_save_last;
  logic o_c2_rest_valid;
  logic i_c2_rest_ready;
  logic [63:0] o_c2_rest_data;
  logic o_c2_rest_last;
  logic i_c0_cop_valid;
  logic o_c0_cop_ready;
  logic [COP_OP_W-1:0] i_c0_cop_op;
  logic [COP_TAG_W-1:0] i_c0_cop_tag;
  logic [COP_DATA_W-1:0] i_c0_cop_src_a;
  logic [COP_DATA_W-1:0] i_c0_cop_src_b;
  logic o_c0_cop_rvalid;
  logic i_c0_cop_rready;
  logic [COP_TAG_W-1:0] o_c0_cop_rtag;
  logic [COP_DATA_W-1:0] o_c0_cop_rdata;
  logic o_c0_cop_rerr;
  logic i_c1_cop_valid;
  logic o_c1_cop_ready;
  logic [COP_OP_W-1:0] i_c1_cop_op;
  logic [COP_TAG_W-1:0] i_c1_cop_tag;
  logic [COP_DATA_W-1:0] i_c1_cop_src_a;
  logic [COP_DATA_W-1:0] i_c1_cop_src_b;
  logic o_c1_cop_rvalid;
  logic i_c1_cop_rready;
  logic [COP_TAG_W-1:0] o_c1_cop_rtag;
  logic [COP_DATA_W-1:0] o_c1_cop_rdata;
  logic o_c1_cop_rerr;
  logic i_c2_cop_valid;
  logic o_c2_cop_ready;
  logic [COP_OP_W-1:0] i_c2_cop_op;
  logic [COP_TAG_W-1:0] i_c2_cop_tag;
  logic [COP_DATA_W-1:0] i_c2_cop_src_a;
  logic [COP_DATA_W-1:0] i_c2_cop_src_b;
  logic o_c2_cop_rvalid;
  logic i_c2_cop_rready;
  logic [COP_TAG_W-1:0] o_c2_cop_rtag;
  logic [COP_DATA_W-1:0] o_c2_cop_rdata;
  logic o_c2_cop_rerr;
  logic o_cp0_rst_n;
  logic o_cp0_valid;
  logic i_cp0_ready;
  logic [COP_OP_W-1:0] o_cp0_op;
  logic [COP_TAG_W-1:0] o_cp0_tag;
  logic [COP_DATA_W-1:0] o_cp0_src_a;
  logic [COP_DATA_W-1:0] o_cp0_src_b;
  logic i_cp0_rvalid;
  logic o_cp0_rready;
  logic [COP_TAG_W-1:0] i_cp0_rtag;
  logic [COP_DATA_W-1:0] i_cp0_rdata;
  logic i_cp0_rerr;
  logic o_cp1_rst_n;
  logic o_cp1_valid;
  logic i_cp1_ready;
  logic [COP_OP_W-1:0] o_cp1_op;
  logic [COP_TAG_W-1:0] o_cp1_tag;
  logic [COP_DATA_W-1:0] o_cp1_src_a;
  logic [COP_DATA_W-1:0] o_cp1_src_b;
  logic i_cp1_rvalid;
  logic o_cp1_rready;
  logic [COP_TAG_W-1:0] i_cp1_rtag;
  logic [COP_DATA_W-1:0] i_cp1_rdata;
  logic i_cp1_rerr;
  logic o_cp2_rst_n;
  logic o_cp2_valid;
  logic i_cp2_ready;
  logic [COP_OP_W-1:0] o_cp2_op;
  logic [COP_TAG_W-1:0] o_cp2_tag;
  logic [COP_DATA_W-1:0] o_cp2_src_a;
  logic [COP_DATA_W-1:0] o_cp2_src_b;
  logic i_cp2_rvalid;
  logic o_cp2_rready;
  logic [COP_TAG_W-1:0] i_cp2_rtag;
  logic [COP_DATA_W-1:0] i_cp2_rdata;
  logic i_cp2_rerr;
  logic o_s0_awvalid;
  logic i_s0_awready;
  logic [AXI_ID_W-1:0] o_s0_awid;
  logic [AXI_ADDR_W-1:0] o_s0_awaddr;
  logic [AXI_LEN_W-1:0] o_s0_awlen;
  logic [2:0] o_s0_awsize;
  logic [1:0] o_s0_awburst;
  logic o_s0_awlock;
  logic [3:0] o_s0_awcache;
  logic [2:0] o_s0_awprot;
  logic [3:0] o_s0_awqos;
  logic o_s0_wvalid;
  logic i_s0_wready;
  logic [AXI_DATA_W-1:0] o_s0_wdata;
  logic [AXI_STRB_W-1:0] o_s0_wstrb;
  logic o_s0_wlast;
  logic i_s0_bvalid;
  logic o_s0_bready;
  logic [AXI_ID_W-1:0] i_s0_bid;
  logic [1:0] i_s0_bresp;
  logic o_s0_arvalid;
  logic i_s0_arready;
  logic [AXI_ID_W-1:0] o_s0_arid;
  logic [AXI_ADDR_W-1:0] o_s0_araddr;
  logic [AXI_LEN_W-1:0] o_s0_arlen;
  logic [2:0] o_s0_arsize;
  logic [1:0] o_s0_arburst;
  logic o_s0_arlock;
  logic [3:0] o_s0_arcache;
  logic [2:0] o_s0_arprot;
  logic [3:0] o_s0_arqos;
  logic i_s0_rvalid;
  logic o_s0_rready;
  logic [AXI_ID_W-1:0] i_s0_rid;
  logic [AXI_DATA_W-1:0] i_s0_rdata;
  logic [1:0] i_s0_rresp;
  logic i_s0_rlast;
  logic o_s1_awvalid;
  logic i_s1_awready;
  logic [AXI_ID_W-1:0] o_s1_awid;
  logic [AXI_ADDR_W-1:0] o_s1_awaddr;
  logic [AXI_LEN_W-1:0] o_s1_awlen;
  logic [2:0] o_s1_awsize;
  logic [1:0] o_s1_awburst;
  logic o_s1_awlock;
  logic [3:0] o_s1_awcache;
  logic [2:0] o_s1_awprot;
  logic [3:0] o_s1_awqos;
  logic o_s1_wvalid;
  logic i_s1_wready;
  logic [AXI_DATA_W-1:0] o_s1_wdata;
  logic [AXI_STRB_W-1:0] o_s1_wstrb;
  logic o_s1_wlast;
  logic i_s1_bvalid;
  logic o_s1_bready;
  logic [AXI_ID_W-1:0] i_s1_bid;
  logic [1:0] i_s1_bresp;
  logic o_s1_arvalid;
  logic i_s1_arready;
  logic [AXI_ID_W-1:0] o_s1_arid;
  logic [AXI_ADDR_W-1:0] o_s1_araddr;
  logic [AXI_LEN_W-1:0] o_s1_arlen;
  logic [2:0] o_s1_arsize;
  logic [1:0] o_s1_arburst;
  logic o_s1_arlock;
  logic [3:0] o_s1_arcache;
  logic [2:0] o_s1_arprot;
  logic [3:0] o_s1_arqos;
  logic i_s1_rvalid;
  logic o_s1_rready;
  logic [AXI_ID_W-1:0] i_s1_rid;
  logic [AXI_DATA_W-1:0] i_s1_rdata;
  logic [1:0] i_s1_rresp;
  logic i_s1_rlast;
  logic i_psel;
  logic i_penable;
  logic i_pwrite;
  logic [APB_ADDR_W-1:0] i_paddr;
  logic [APB_DATA_W-1:0] i_pwdata;
  logic [3:0] i_pstrb;
  logic [2:0] i_pprot;
  logic [APB_DATA_W-1:0] o_prdata;
  logic o_pready;
  logic o_pslverr;
  logic [NUM_EXT_ALARM-1:0] i_alarm_t;
  logic [NUM_EXT_ALARM-1:0] i_alarm_f;
  logic o_irq;
  logic o_nmi;
  logic [1:0] o_failsafe;

  hwd_dcls u_dut (.*);

  // --------------------------------------------------------------------------
  // Clocks
  // --------------------------------------------------------------------------
  initial begin
    i_clk = 1'b0;
    forever #(CORE_HALF_PS * 1ps) i_clk = ~i_clk;
  end

  initial begin
    i_ref_clk = 1'b0;
    forever #(REF_HALF_PS * 1ps) i_ref_clk = ~i_ref_clk;
  end

  // --------------------------------------------------------------------------
  // Quiet inputs
  // --------------------------------------------------------------------------
  // Every alarm pair is healthy, with its two rails apart.
  initial begin
    i_c0_awvalid = '0;
    i_c0_awid = '0;
    i_c0_awaddr = '0;
    i_c0_awlen = '0;
    i_c0_awsize = '0;
    i_c0_awburst = '0;
    i_c0_awlock = '0;
    i_c0_awcache = '0;
    i_c0_awprot = '0;
    i_c0_awqos = '0;
    i_c0_wvalid = '0;
    i_c0_wdata = '0;
    i_c0_wstrb = '0;
    i_c0_wlast = '0;
    i_c0_bready = '0;
    i_c0_arvalid = '0;
    i_c0_arid = '0;
    i_c0_araddr = '0;
    i_c0_arlen = '0;
    i_c0_arsize = '0;
    i_c0_arburst = '0;
    i_c0_arlock = '0;
    i_c0_arcache = '0;
    i_c0_arprot = '0;
    i_c0_arqos = '0;
    i_c0_rready = '0;
    i_c0_tcm_req = '0;
    i_c0_tcm_we = '0;
    i_c0_tcm_addr = '0;
    i_c0_tcm_wdata = '0;
    i_c0_tcm_wstrb = '0;
    i_c0_irq_in = '0;
    i_c0_dbg_req_in = 1'b0;
    i_c0_halted = '0;
    i_c0_save_valid = '0;
    i_c0_save_data = '0;
    i_c0_save_last = '0;
    i_c0_rest_ready = '0;
    i_c1_awvalid = '0;
    i_c1_awid = '0;
    i_c1_awaddr = '0;
    i_c1_awlen = '0;
    i_c1_awsize = '0;
    i_c1_awburst = '0;
    i_c1_awlock = '0;
    i_c1_awcache = '0;
    i_c1_awprot = '0;
    i_c1_awqos = '0;
    i_c1_wvalid = '0;
    i_c1_wdata = '0;
    i_c1_wstrb = '0;
    i_c1_wlast = '0;
    i_c1_bready = '0;
    i_c1_arvalid = '0;
    i_c1_arid = '0;
    i_c1_araddr = '0;
    i_c1_arlen = '0;
    i_c1_arsize = '0;
    i_c1_arburst = '0;
    i_c1_arlock = '0;
    i_c1_arcache = '0;
    i_c1_arprot = '0;
    i_c1_arqos = '0;
    i_c1_rready = '0;
    i_c1_tcm_req = '0;
    i_c1_tcm_we = '0;
    i_c1_tcm_addr = '0;
    i_c1_tcm_wdata = '0;
    i_c1_tcm_wstrb = '0;
    i_c1_irq_in = '0;
    i_c1_dbg_req_in = 1'b0;
    i_c1_halted = '0;
    i_c1_save_valid = '0;
    i_c1_save_data = '0;
    i_c1_save_last = '0;
    i_c1_rest_ready = '0;
    i_c2_awvalid = '0;
    i_c2_awid = '0;
    i_c2_awaddr = '0;
    i_c2_awlen = '0;
    i_c2_awsize = '0;
    i_c2_awburst = '0;
    i_c2_awlock = '0;
    i_c2_awcache = '0;
    i_c2_awprot = '0;
    i_c2_awqos = '0;
    i_c2_wvalid = '0;
    i_c2_wdata = '0;
    i_c2_wstrb = '0;
    i_c2_wlast = '0;
    i_c2_bready = '0;
    i_c2_arvalid = '0;
    i_c2_arid = '0;
    i_c2_araddr = '0;
    i_c2_arlen = '0;
    i_c2_arsize = '0;
    i_c2_arburst = '0;
    i_c2_arlock = '0;
    i_c2_arcache = '0;
    i_c2_arprot = '0;
    i_c2_arqos = '0;
    i_c2_rready = '0;
    i_c2_tcm_req = '0;
    i_c2_tcm_we = '0;
    i_c2_tcm_addr = '0;
    i_c2_tcm_wdata = '0;
    i_c2_tcm_wstrb = '0;
    i_c2_irq_in = '0;
    i_c2_dbg_req_in = 1'b0;
    i_c2_halted = '0;
    i_c2_save_valid = '0;
    i_c2_save_data = '0;
    i_c2_save_last = '0;
    i_c2_rest_ready = '0;
    i_c0_cop_valid = '0;
    i_c0_cop_op = '0;
    i_c0_cop_tag = '0;
    i_c0_cop_src_a = '0;
    i_c0_cop_src_b = '0;
    i_c0_cop_rready = '0;
    i_c1_cop_valid = '0;
    i_c1_cop_op = '0;
    i_c1_cop_tag = '0;
    i_c1_cop_src_a = '0;
    i_c1_cop_src_b = '0;
    i_c1_cop_rready = '0;
    i_c2_cop_valid = '0;
    i_c2_cop_op = '0;
    i_c2_cop_tag = '0;
    i_c2_cop_src_a = '0;
    i_c2_cop_src_b = '0;
    i_c2_cop_rready = '0;
    i_cp0_ready = '0;
    i_cp0_rvalid = '0;
    i_cp0_rtag = '0;
    i_cp0_rdata = '0;
    i_cp0_rerr = '0;
    i_cp1_ready = '0;
    i_cp1_rvalid = '0;
    i_cp1_rtag = '0;
    i_cp1_rdata = '0;
    i_cp1_rerr = '0;
    i_cp2_ready = '0;
    i_cp2_rvalid = '0;
    i_cp2_rtag = '0;
    i_cp2_rdata = '0;
    i_cp2_rerr = '0;
    i_s0_awready = '0;
    i_s0_wready = '0;
    i_s0_bvalid = '0;
    i_s0_bid = '0;
    i_s0_bresp = '0;
    i_s0_arready = '0;
    i_s0_rvalid = '0;
    i_s0_rid = '0;
    i_s0_rdata = '0;
    i_s0_rresp = '0;
    i_s0_rlast = '0;
    i_s1_awready = '0;
    i_s1_wready = '0;
    i_s1_bvalid = '0;
    i_s1_bid = '0;
    i_s1_bresp = '0;
    i_s1_arready = '0;
    i_s1_rvalid = '0;
    i_s1_rid = '0;
    i_s1_rdata = '0;
    i_s1_rresp = '0;
    i_s1_rlast = '0;
    i_psel = '0;
    i_penable = '0;
    i_pwrite = '0;
    i_paddr = '0;
    i_pwdata = '0;
    i_pstrb = '0;
    i_pprot = '0;
    i_alarm_t = '1;
    i_alarm_f = '0;
  end

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  logic control_unknown;

  assign control_unknown = $isunknown(
      {
        o_c0_awready,
        o_c0_wready,
        o_c0_bvalid,
        o_c0_arready,
        o_c0_rvalid,
        o_c0_tcm_ready,
        o_c0_tcm_err,
        o_c0_irq,
        o_c0_dbg_req,
        o_c0_irq_hold,
        o_c0_halt_req,
        o_c0_resume,
        o_c0_rst_n,
        o_c0_save_req,
        o_c0_save_ready,
        o_c0_rest_valid,
        o_c1_awready,
        o_c1_wready,
        o_c1_bvalid,
        o_c1_arready,
        o_c1_rvalid,
        o_c1_tcm_ready,
        o_c1_tcm_err,
        o_c1_irq,
        o_c1_dbg_req,
        o_c1_irq_hold,
        o_c1_halt_req,
        o_c1_resume,
        o_c1_rst_n,
        o_c1_save_req,
        o_c1_save_ready,
        o_c1_rest_valid,
        o_c2_awready,
        o_c2_wready,
        o_c2_bvalid,
        o_c2_arready,
        o_c2_rvalid,
        o_c2_tcm_ready,
        o_c2_tcm_err,
        o_c2_irq,
        o_c2_dbg_req,
        o_c2_irq_hold,
        o_c2_halt_req,
        o_c2_resume,
        o_c2_rst_n,
        o_c2_save_req,
        o_c2_save_ready,
        o_c2_rest_valid,
        o_c0_cop_ready,
        o_c0_cop_rvalid,
        o_c1_cop_ready,
        o_c1_cop_rvalid,
        o_c2_cop_ready,
        o_c2_cop_rvalid,
        o_cp0_rst_n,
        o_cp0_valid,
        o_cp0_rready,
        o_cp1_rst_n,
        o_cp1_valid,
        o_cp1_rready,
        o_cp2_rst_n,
        o_cp2_valid,
        o_cp2_rready,
        o_s0_awvalid,
        o_s0_wvalid,
        o_s0_bready,
        o_s0_arvalid,
        o_s0_rready,
        o_s1_awvalid,
        o_s1_wvalid,
        o_s1_bready,
        o_s1_arvalid,
        o_s1_rready,
        o_pready,
        o_pslverr,
        o_irq,
        o_nmi,
        o_failsafe
      }
  );

  task automatic report_unknown();
    if ($isunknown(o_c0_awready)) $display("unknown at %0t: o_c0_awready", $time);
    if ($isunknown(o_c0_wready)) $display("unknown at %0t: o_c0_wready", $time);
    if ($isunknown(o_c0_bvalid)) $display("unknown at %0t: o_c0_bvalid", $time);
    if ($isunknown(o_c0_arready)) $display("unknown at %0t: o_c0_arready", $time);
    if ($isunknown(o_c0_rvalid)) $display("unknown at %0t: o_c0_rvalid", $time);
    if ($isunknown(o_c0_tcm_ready)) $display("unknown at %0t: o_c0_tcm_ready", $time);
    if ($isunknown(o_c0_tcm_err)) $display("unknown at %0t: o_c0_tcm_err", $time);
    if ($isunknown(o_c0_irq)) $display("unknown at %0t: o_c0_irq", $time);
    if ($isunknown(o_c0_dbg_req)) $display("unknown at %0t: o_c0_dbg_req", $time);
    if ($isunknown(o_c0_irq_hold)) $display("unknown at %0t: o_c0_irq_hold", $time);
    if ($isunknown(o_c0_halt_req)) $display("unknown at %0t: o_c0_halt_req", $time);
    if ($isunknown(o_c0_resume)) $display("unknown at %0t: o_c0_resume", $time);
    if ($isunknown(o_c0_rst_n)) $display("unknown at %0t: o_c0_rst_n", $time);
    if ($isunknown(o_c0_save_req)) $display("unknown at %0t: o_c0_save_req", $time);
    if ($isunknown(o_c0_save_ready)) $display("unknown at %0t: o_c0_save_ready", $time);
    if ($isunknown(o_c0_rest_valid)) $display("unknown at %0t: o_c0_rest_valid", $time);
    if ($isunknown(o_c1_awready)) $display("unknown at %0t: o_c1_awready", $time);
    if ($isunknown(o_c1_wready)) $display("unknown at %0t: o_c1_wready", $time);
    if ($isunknown(o_c1_bvalid)) $display("unknown at %0t: o_c1_bvalid", $time);
    if ($isunknown(o_c1_arready)) $display("unknown at %0t: o_c1_arready", $time);
    if ($isunknown(o_c1_rvalid)) $display("unknown at %0t: o_c1_rvalid", $time);
    if ($isunknown(o_c1_tcm_ready)) $display("unknown at %0t: o_c1_tcm_ready", $time);
    if ($isunknown(o_c1_tcm_err)) $display("unknown at %0t: o_c1_tcm_err", $time);
    if ($isunknown(o_c1_irq)) $display("unknown at %0t: o_c1_irq", $time);
    if ($isunknown(o_c1_dbg_req)) $display("unknown at %0t: o_c1_dbg_req", $time);
    if ($isunknown(o_c1_irq_hold)) $display("unknown at %0t: o_c1_irq_hold", $time);
    if ($isunknown(o_c1_halt_req)) $display("unknown at %0t: o_c1_halt_req", $time);
    if ($isunknown(o_c1_resume)) $display("unknown at %0t: o_c1_resume", $time);
    if ($isunknown(o_c1_rst_n)) $display("unknown at %0t: o_c1_rst_n", $time);
    if ($isunknown(o_c1_save_req)) $display("unknown at %0t: o_c1_save_req", $time);
    if ($isunknown(o_c1_save_ready)) $display("unknown at %0t: o_c1_save_ready", $time);
    if ($isunknown(o_c1_rest_valid)) $display("unknown at %0t: o_c1_rest_valid", $time);
    if ($isunknown(o_c2_awready)) $display("unknown at %0t: o_c2_awready", $time);
    if ($isunknown(o_c2_wready)) $display("unknown at %0t: o_c2_wready", $time);
    if ($isunknown(o_c2_bvalid)) $display("unknown at %0t: o_c2_bvalid", $time);
    if ($isunknown(o_c2_arready)) $display("unknown at %0t: o_c2_arready", $time);
    if ($isunknown(o_c2_rvalid)) $display("unknown at %0t: o_c2_rvalid", $time);
    if ($isunknown(o_c2_tcm_ready)) $display("unknown at %0t: o_c2_tcm_ready", $time);
    if ($isunknown(o_c2_tcm_err)) $display("unknown at %0t: o_c2_tcm_err", $time);
    if ($isunknown(o_c2_irq)) $display("unknown at %0t: o_c2_irq", $time);
    if ($isunknown(o_c2_dbg_req)) $display("unknown at %0t: o_c2_dbg_req", $time);
    if ($isunknown(o_c2_irq_hold)) $display("unknown at %0t: o_c2_irq_hold", $time);
    if ($isunknown(o_c2_halt_req)) $display("unknown at %0t: o_c2_halt_req", $time);
    if ($isunknown(o_c2_resume)) $display("unknown at %0t: o_c2_resume", $time);
    if ($isunknown(o_c2_rst_n)) $display("unknown at %0t: o_c2_rst_n", $time);
    if ($isunknown(o_c2_save_req)) $display("unknown at %0t: o_c2_save_req", $time);
    if ($isunknown(o_c2_save_ready)) $display("unknown at %0t: o_c2_save_ready", $time);
    if ($isunknown(o_c2_rest_valid)) $display("unknown at %0t: o_c2_rest_valid", $time);
    if ($isunknown(o_c0_cop_ready)) $display("unknown at %0t: o_c0_cop_ready", $time);
    if ($isunknown(o_c0_cop_rvalid)) $display("unknown at %0t: o_c0_cop_rvalid", $time);
    if ($isunknown(o_c1_cop_ready)) $display("unknown at %0t: o_c1_cop_ready", $time);
    if ($isunknown(o_c1_cop_rvalid)) $display("unknown at %0t: o_c1_cop_rvalid", $time);
    if ($isunknown(o_c2_cop_ready)) $display("unknown at %0t: o_c2_cop_ready", $time);
    if ($isunknown(o_c2_cop_rvalid)) $display("unknown at %0t: o_c2_cop_rvalid", $time);
    if ($isunknown(o_cp0_rst_n)) $display("unknown at %0t: o_cp0_rst_n", $time);
    if ($isunknown(o_cp0_valid)) $display("unknown at %0t: o_cp0_valid", $time);
    if ($isunknown(o_cp0_rready)) $display("unknown at %0t: o_cp0_rready", $time);
    if ($isunknown(o_cp1_rst_n)) $display("unknown at %0t: o_cp1_rst_n", $time);
    if ($isunknown(o_cp1_valid)) $display("unknown at %0t: o_cp1_valid", $time);
    if ($isunknown(o_cp1_rready)) $display("unknown at %0t: o_cp1_rready", $time);
    if ($isunknown(o_cp2_rst_n)) $display("unknown at %0t: o_cp2_rst_n", $time);
    if ($isunknown(o_cp2_valid)) $display("unknown at %0t: o_cp2_valid", $time);
    if ($isunknown(o_cp2_rready)) $display("unknown at %0t: o_cp2_rready", $time);
    if ($isunknown(o_s0_awvalid)) $display("unknown at %0t: o_s0_awvalid", $time);
    if ($isunknown(o_s0_wvalid)) $display("unknown at %0t: o_s0_wvalid", $time);
    if ($isunknown(o_s0_bready)) $display("unknown at %0t: o_s0_bready", $time);
    if ($isunknown(o_s0_arvalid)) $display("unknown at %0t: o_s0_arvalid", $time);
    if ($isunknown(o_s0_rready)) $display("unknown at %0t: o_s0_rready", $time);
    if ($isunknown(o_s1_awvalid)) $display("unknown at %0t: o_s1_awvalid", $time);
    if ($isunknown(o_s1_wvalid)) $display("unknown at %0t: o_s1_wvalid", $time);
    if ($isunknown(o_s1_bready)) $display("unknown at %0t: o_s1_bready", $time);
    if ($isunknown(o_s1_arvalid)) $display("unknown at %0t: o_s1_arvalid", $time);
    if ($isunknown(o_s1_rready)) $display("unknown at %0t: o_s1_rready", $time);
    if ($isunknown(o_pready)) $display("unknown at %0t: o_pready", $time);
    if ($isunknown(o_pslverr)) $display("unknown at %0t: o_pslverr", $time);
    if ($isunknown(o_irq)) $display("unknown at %0t: o_irq", $time);
    if ($isunknown(o_nmi)) $display("unknown at %0t: o_nmi", $time);
    if ($isunknown(o_failsafe)) $display("unknown at %0t: o_failsafe", $time);
  endtask

  // --------------------------------------------------------------------------
  // Reset and checks
  // --------------------------------------------------------------------------
  int unknown_cycles;

  initial begin
    unknown_cycles = 0;
    i_rst_n = 1'b0;
    i_ref_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge i_ref_clk);
    @(negedge i_clk);
    i_rst_n = 1'b1;
    @(negedge i_ref_clk);
    i_ref_rst_n = 1'b1;

    // Outputs are read at the falling edge, away from the registers' update.
    repeat (CHECK_CYCLES) begin
      @(negedge i_clk);
      if (control_unknown) begin
        unknown_cycles++;
        if (unknown_cycles == 1) report_unknown();
      end
    end

    if (unknown_cycles == 0) begin
      $display("gls reset: PASS, every control output known for %0d cycles after reset",
               CHECK_CYCLES);
    end else begin
      $error("gls reset: FAIL, control outputs unknown in %0d of %0d cycles", unknown_cycles,
             CHECK_CYCLES);
    end
    $finish;
  end

endmodule

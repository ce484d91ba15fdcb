// ============================================================================
// hwd_ports.sv  Core and system port packing of the top
// ============================================================================

module hwd_ports
  import hwd_pkg::*;
#(
    parameter int CORES = 2
) (
    // Port enable from the reset stage
    input  logic                       i_port_rst_n,
    // Core 0 AXI4 subordinate
    input  logic                       i_c0_awvalid,
    output logic                       o_c0_awready,
    input  logic      [  AXI_ID_W-1:0] i_c0_awid,
    input  logic      [AXI_ADDR_W-1:0] i_c0_awaddr,
    input  logic      [ AXI_LEN_W-1:0] i_c0_awlen,
    input  logic      [           2:0] i_c0_awsize,
    input  logic      [           1:0] i_c0_awburst,
    input  logic                       i_c0_awlock,
    input  logic      [           3:0] i_c0_awcache,
    input  logic      [           2:0] i_c0_awprot,
    input  logic      [           3:0] i_c0_awqos,
    input  logic                       i_c0_wvalid,
    output logic                       o_c0_wready,
    input  logic      [AXI_DATA_W-1:0] i_c0_wdata,
    input  logic      [AXI_STRB_W-1:0] i_c0_wstrb,
    input  logic                       i_c0_wlast,
    output logic                       o_c0_bvalid,
    input  logic                       i_c0_bready,
    output logic      [  AXI_ID_W-1:0] o_c0_bid,
    output logic      [           1:0] o_c0_bresp,
    input  logic                       i_c0_arvalid,
    output logic                       o_c0_arready,
    input  logic      [  AXI_ID_W-1:0] i_c0_arid,
    input  logic      [AXI_ADDR_W-1:0] i_c0_araddr,
    input  logic      [ AXI_LEN_W-1:0] i_c0_arlen,
    input  logic      [           2:0] i_c0_arsize,
    input  logic      [           1:0] i_c0_arburst,
    input  logic                       i_c0_arlock,
    input  logic      [           3:0] i_c0_arcache,
    input  logic      [           2:0] i_c0_arprot,
    input  logic      [           3:0] i_c0_arqos,
    output logic                       o_c0_rvalid,
    input  logic                       i_c0_rready,
    output logic      [  AXI_ID_W-1:0] o_c0_rid,
    output logic      [AXI_DATA_W-1:0] o_c0_rdata,
    output logic      [           1:0] o_c0_rresp,
    output logic                       o_c0_rlast,
    // Core 0 TCM port
    input  logic                       i_c0_tcm_req,
    input  logic                       i_c0_tcm_we,
    input  logic      [TCM_ADDR_W-1:0] i_c0_tcm_addr,
    input  logic      [TCM_DATA_W-1:0] i_c0_tcm_wdata,
    input  logic      [TCM_STRB_W-1:0] i_c0_tcm_wstrb,
    output logic                       o_c0_tcm_ready,
    output logic      [TCM_DATA_W-1:0] o_c0_tcm_rdata,
    output logic                       o_c0_tcm_err,
    // Core 0 interrupts and control
    input  logic      [   NUM_IRQ-1:0] i_c0_irq_in,
    output logic      [   NUM_IRQ-1:0] o_c0_irq,
    input  logic                       i_c0_dbg_req_in,
    output logic                       o_c0_dbg_req,
    output logic                       o_c0_irq_hold,
    output logic                       o_c0_halt_req,
    input  logic                       i_c0_halted,
    output logic                       o_c0_resume,
    output logic                       o_c0_rst_n,
    // Core 0 state save and restore
    output logic                       o_c0_save_req,
    input  logic                       i_c0_save_valid,
    output logic                       o_c0_save_ready,
    input  logic      [          63:0] i_c0_save_data,
    input  logic                       i_c0_save_last,
    output logic                       o_c0_rest_valid,
    input  logic                       i_c0_rest_ready,
    output logic      [          63:0] o_c0_rest_data,
    output logic                       o_c0_rest_last,
    // Core 1 AXI4 subordinate
    input  logic                       i_c1_awvalid,
    output logic                       o_c1_awready,
    input  logic      [  AXI_ID_W-1:0] i_c1_awid,
    input  logic      [AXI_ADDR_W-1:0] i_c1_awaddr,
    input  logic      [ AXI_LEN_W-1:0] i_c1_awlen,
    input  logic      [           2:0] i_c1_awsize,
    input  logic      [           1:0] i_c1_awburst,
    input  logic                       i_c1_awlock,
    input  logic      [           3:0] i_c1_awcache,
    input  logic      [           2:0] i_c1_awprot,
    input  logic      [           3:0] i_c1_awqos,
    input  logic                       i_c1_wvalid,
    output logic                       o_c1_wready,
    input  logic      [AXI_DATA_W-1:0] i_c1_wdata,
    input  logic      [AXI_STRB_W-1:0] i_c1_wstrb,
    input  logic                       i_c1_wlast,
    output logic                       o_c1_bvalid,
    input  logic                       i_c1_bready,
    output logic      [  AXI_ID_W-1:0] o_c1_bid,
    output logic      [           1:0] o_c1_bresp,
    input  logic                       i_c1_arvalid,
    output logic                       o_c1_arready,
    input  logic      [  AXI_ID_W-1:0] i_c1_arid,
    input  logic      [AXI_ADDR_W-1:0] i_c1_araddr,
    input  logic      [ AXI_LEN_W-1:0] i_c1_arlen,
    input  logic      [           2:0] i_c1_arsize,
    input  logic      [           1:0] i_c1_arburst,
    input  logic                       i_c1_arlock,
    input  logic      [           3:0] i_c1_arcache,
    input  logic      [           2:0] i_c1_arprot,
    input  logic      [           3:0] i_c1_arqos,
    output logic                       o_c1_rvalid,
    input  logic                       i_c1_rready,
    output logic      [  AXI_ID_W-1:0] o_c1_rid,
    output logic      [AXI_DATA_W-1:0] o_c1_rdata,
    output logic      [           1:0] o_c1_rresp,
    output logic                       o_c1_rlast,
    // Core 1 TCM port
    input  logic                       i_c1_tcm_req,
    input  logic                       i_c1_tcm_we,
    input  logic      [TCM_ADDR_W-1:0] i_c1_tcm_addr,
    input  logic      [TCM_DATA_W-1:0] i_c1_tcm_wdata,
    input  logic      [TCM_STRB_W-1:0] i_c1_tcm_wstrb,
    output logic                       o_c1_tcm_ready,
    output logic      [TCM_DATA_W-1:0] o_c1_tcm_rdata,
    output logic                       o_c1_tcm_err,
    // Core 1 interrupts and control
    input  logic      [   NUM_IRQ-1:0] i_c1_irq_in,
    output logic      [   NUM_IRQ-1:0] o_c1_irq,
    input  logic                       i_c1_dbg_req_in,
    output logic                       o_c1_dbg_req,
    output logic                       o_c1_irq_hold,
    output logic                       o_c1_halt_req,
    input  logic                       i_c1_halted,
    output logic                       o_c1_resume,
    output logic                       o_c1_rst_n,
    // Core 1 state save and restore
    output logic                       o_c1_save_req,
    input  logic                       i_c1_save_valid,
    output logic                       o_c1_save_ready,
    input  logic      [          63:0] i_c1_save_data,
    input  logic                       i_c1_save_last,
    output logic                       o_c1_rest_valid,
    input  logic                       i_c1_rest_ready,
    output logic      [          63:0] o_c1_rest_data,
    output logic                       o_c1_rest_last,
    // Core 2 AXI4 subordinate
    input  logic                       i_c2_awvalid,
    output logic                       o_c2_awready,
    input  logic      [  AXI_ID_W-1:0] i_c2_awid,
    input  logic      [AXI_ADDR_W-1:0] i_c2_awaddr,
    input  logic      [ AXI_LEN_W-1:0] i_c2_awlen,
    input  logic      [           2:0] i_c2_awsize,
    input  logic      [           1:0] i_c2_awburst,
    input  logic                       i_c2_awlock,
    input  logic      [           3:0] i_c2_awcache,
    input  logic      [           2:0] i_c2_awprot,
    input  logic      [           3:0] i_c2_awqos,
    input  logic                       i_c2_wvalid,
    output logic                       o_c2_wready,
    input  logic      [AXI_DATA_W-1:0] i_c2_wdata,
    input  logic      [AXI_STRB_W-1:0] i_c2_wstrb,
    input  logic                       i_c2_wlast,
    output logic                       o_c2_bvalid,
    input  logic                       i_c2_bready,
    output logic      [  AXI_ID_W-1:0] o_c2_bid,
    output logic      [           1:0] o_c2_bresp,
    input  logic                       i_c2_arvalid,
    output logic                       o_c2_arready,
    input  logic      [  AXI_ID_W-1:0] i_c2_arid,
    input  logic      [AXI_ADDR_W-1:0] i_c2_araddr,
    input  logic      [ AXI_LEN_W-1:0] i_c2_arlen,
    input  logic      [           2:0] i_c2_arsize,
    input  logic      [           1:0] i_c2_arburst,
    input  logic                       i_c2_arlock,
    input  logic      [           3:0] i_c2_arcache,
    input  logic      [           2:0] i_c2_arprot,
    input  logic      [           3:0] i_c2_arqos,
    output logic                       o_c2_rvalid,
    input  logic                       i_c2_rready,
    output logic      [  AXI_ID_W-1:0] o_c2_rid,
    output logic      [AXI_DATA_W-1:0] o_c2_rdata,
    output logic      [           1:0] o_c2_rresp,
    output logic                       o_c2_rlast,
    // Core 2 TCM port
    input  logic                       i_c2_tcm_req,
    input  logic                       i_c2_tcm_we,
    input  logic      [TCM_ADDR_W-1:0] i_c2_tcm_addr,
    input  logic      [TCM_DATA_W-1:0] i_c2_tcm_wdata,
    input  logic      [TCM_STRB_W-1:0] i_c2_tcm_wstrb,
    output logic                       o_c2_tcm_ready,
    output logic      [TCM_DATA_W-1:0] o_c2_tcm_rdata,
    output logic                       o_c2_tcm_err,
    // Core 2 interrupts and control
    output logic      [   NUM_IRQ-1:0] o_c2_irq,
    output logic                       o_c2_dbg_req,
    output logic                       o_c2_irq_hold,
    output logic                       o_c2_halt_req,
    input  logic                       i_c2_halted,
    output logic                       o_c2_resume,
    output logic                       o_c2_rst_n,
    // Core 2 state save and restore
    output logic                       o_c2_save_req,
    input  logic                       i_c2_save_valid,
    output logic                       o_c2_save_ready,
    input  logic      [          63:0] i_c2_save_data,
    input  logic                       i_c2_save_last,
    output logic                       o_c2_rest_valid,
    input  logic                       i_c2_rest_ready,
    output logic      [          63:0] o_c2_rest_data,
    output logic                       o_c2_rest_last,
    // System AXI4 manager 0
    output logic                       o_s0_awvalid,
    input  logic                       i_s0_awready,
    output logic      [  AXI_ID_W-1:0] o_s0_awid,
    output logic      [AXI_ADDR_W-1:0] o_s0_awaddr,
    output logic      [ AXI_LEN_W-1:0] o_s0_awlen,
    output logic      [           2:0] o_s0_awsize,
    output logic      [           1:0] o_s0_awburst,
    output logic                       o_s0_awlock,
    output logic      [           3:0] o_s0_awcache,
    output logic      [           2:0] o_s0_awprot,
    output logic      [           3:0] o_s0_awqos,
    output logic                       o_s0_wvalid,
    input  logic                       i_s0_wready,
    output logic      [AXI_DATA_W-1:0] o_s0_wdata,
    output logic      [AXI_STRB_W-1:0] o_s0_wstrb,
    output logic                       o_s0_wlast,
    input  logic                       i_s0_bvalid,
    output logic                       o_s0_bready,
    input  logic      [  AXI_ID_W-1:0] i_s0_bid,
    input  logic      [           1:0] i_s0_bresp,
    output logic                       o_s0_arvalid,
    input  logic                       i_s0_arready,
    output logic      [  AXI_ID_W-1:0] o_s0_arid,
    output logic      [AXI_ADDR_W-1:0] o_s0_araddr,
    output logic      [ AXI_LEN_W-1:0] o_s0_arlen,
    output logic      [           2:0] o_s0_arsize,
    output logic      [           1:0] o_s0_arburst,
    output logic                       o_s0_arlock,
    output logic      [           3:0] o_s0_arcache,
    output logic      [           2:0] o_s0_arprot,
    output logic      [           3:0] o_s0_arqos,
    input  logic                       i_s0_rvalid,
    output logic                       o_s0_rready,
    input  logic      [  AXI_ID_W-1:0] i_s0_rid,
    input  logic      [AXI_DATA_W-1:0] i_s0_rdata,
    input  logic      [           1:0] i_s0_rresp,
    input  logic                       i_s0_rlast,
    // System AXI4 manager 1
    output logic                       o_s1_awvalid,
    input  logic                       i_s1_awready,
    output logic      [  AXI_ID_W-1:0] o_s1_awid,
    output logic      [AXI_ADDR_W-1:0] o_s1_awaddr,
    output logic      [ AXI_LEN_W-1:0] o_s1_awlen,
    output logic      [           2:0] o_s1_awsize,
    output logic      [           1:0] o_s1_awburst,
    output logic                       o_s1_awlock,
    output logic      [           3:0] o_s1_awcache,
    output logic      [           2:0] o_s1_awprot,
    output logic      [           3:0] o_s1_awqos,
    output logic                       o_s1_wvalid,
    input  logic                       i_s1_wready,
    output logic      [AXI_DATA_W-1:0] o_s1_wdata,
    output logic      [AXI_STRB_W-1:0] o_s1_wstrb,
    output logic                       o_s1_wlast,
    input  logic                       i_s1_bvalid,
    output logic                       o_s1_bready,
    input  logic      [  AXI_ID_W-1:0] i_s1_bid,
    input  logic      [           1:0] i_s1_bresp,
    output logic                       o_s1_arvalid,
    input  logic                       i_s1_arready,
    output logic      [  AXI_ID_W-1:0] o_s1_arid,
    output logic      [AXI_ADDR_W-1:0] o_s1_araddr,
    output logic      [ AXI_LEN_W-1:0] o_s1_arlen,
    output logic      [           2:0] o_s1_arsize,
    output logic      [           1:0] o_s1_arburst,
    output logic                       o_s1_arlock,
    output logic      [           3:0] o_s1_arcache,
    output logic      [           2:0] o_s1_arprot,
    output logic      [           3:0] o_s1_arqos,
    input  logic                       i_s1_rvalid,
    output logic                       o_s1_rready,
    input  logic      [  AXI_ID_W-1:0] i_s1_rid,
    input  logic      [AXI_DATA_W-1:0] i_s1_rdata,
    input  logic      [           1:0] i_s1_rresp,
    input  logic                       i_s1_rlast,
    // APB4 response
    input  logic                       i_apb_ready,
    input  logic                       i_apb_slverr,
    output logic                       o_pready,
    output logic                       o_pslverr,
    // Core-side bundles
    output core_out_t                  o_core_out       [    CORES],
    input  cop_down_t                  i_core_cop       [    CORES],
    output logic      [   NUM_IRQ-1:0] o_soc_irq        [NUM_CORES],
    output logic                       o_soc_dbg_req    [NUM_CORES],
    input  axi_rsp_t                   i_core_rsp       [    CORES],
    input  tcm_rsp_t                   i_core_tcm       [    CORES],
    input  logic      [   NUM_IRQ-1:0] i_core_irq       [    CORES],
    input  logic                       i_core_dbg_req   [    CORES],
    input  logic                       i_core_irq_hold  [    CORES],
    input  logic                       i_core_halt_req  [    CORES],
    input  logic                       i_core_resume    [    CORES],
    input  logic                       i_core_rst_n     [    CORES],
    input  logic                       i_core_save_req  [    CORES],
    input  logic                       i_core_save_ready[    CORES],
    input  stream_t                    i_core_rest      [    CORES],
    // System-side bundles
    input  axi_req_t                   i_sys_req        [NUM_CORES],
    output axi_rsp_t                   o_sys_rsp        [NUM_CORES]
);

  // ==========================================================================
  // Configuration port
  // ==========================================================================

  assign o_pready = i_apb_ready & i_port_rst_n;
  assign o_pslverr = i_apb_slverr & i_port_rst_n;

  // ==========================================================================
  // Core 0 and core 1
  // ==========================================================================

  // Core 0 outputs
  assign o_core_out[0].axi.aw.id = i_c0_awid;
  assign o_core_out[0].axi.aw.addr = i_c0_awaddr;
  assign o_core_out[0].axi.aw.len = i_c0_awlen;
  assign o_core_out[0].axi.aw.size = i_c0_awsize;
  assign o_core_out[0].axi.aw.burst = i_c0_awburst;
  assign o_core_out[0].axi.aw.lock = i_c0_awlock;
  assign o_core_out[0].axi.aw.cache = i_c0_awcache;
  assign o_core_out[0].axi.aw.prot = i_c0_awprot;
  assign o_core_out[0].axi.aw.qos = i_c0_awqos;
  assign o_core_out[0].axi.aw_valid = i_c0_awvalid;
  assign o_core_out[0].axi.w.data = i_c0_wdata;
  assign o_core_out[0].axi.w.strb = i_c0_wstrb;
  assign o_core_out[0].axi.w.last = i_c0_wlast;
  assign o_core_out[0].axi.w_valid = i_c0_wvalid;
  assign o_core_out[0].axi.b_ready = i_c0_bready;
  assign o_core_out[0].axi.ar.id = i_c0_arid;
  assign o_core_out[0].axi.ar.addr = i_c0_araddr;
  assign o_core_out[0].axi.ar.len = i_c0_arlen;
  assign o_core_out[0].axi.ar.size = i_c0_arsize;
  assign o_core_out[0].axi.ar.burst = i_c0_arburst;
  assign o_core_out[0].axi.ar.lock = i_c0_arlock;
  assign o_core_out[0].axi.ar.cache = i_c0_arcache;
  assign o_core_out[0].axi.ar.prot = i_c0_arprot;
  assign o_core_out[0].axi.ar.qos = i_c0_arqos;
  assign o_core_out[0].axi.ar_valid = i_c0_arvalid;
  assign o_core_out[0].axi.r_ready = i_c0_rready;
  assign o_core_out[0].tcm.req = i_c0_tcm_req;
  assign o_core_out[0].tcm.we = i_c0_tcm_we;
  assign o_core_out[0].tcm.addr = i_c0_tcm_addr;
  assign o_core_out[0].tcm.wdata = i_c0_tcm_wdata;
  assign o_core_out[0].tcm.wstrb = i_c0_tcm_wstrb;
  assign o_core_out[0].halted = i_c0_halted;
  assign o_core_out[0].save.valid = i_c0_save_valid;
  assign o_core_out[0].save.data = i_c0_save_data;
  assign o_core_out[0].save.last = i_c0_save_last;
  assign o_core_out[0].rest_ready = i_c0_rest_ready;
  assign o_core_out[0].cop = i_core_cop[0];
  assign o_soc_irq[0] = i_c0_irq_in;
  assign o_soc_dbg_req[0] = i_c0_dbg_req_in;

  // Core 0 inputs
  assign o_c0_awready = i_core_rsp[0].aw_ready & i_port_rst_n;
  assign o_c0_wready = i_core_rsp[0].w_ready & i_port_rst_n;
  assign o_c0_bvalid = i_core_rsp[0].b_valid & i_port_rst_n;
  assign o_c0_bid = i_core_rsp[0].b.id;
  assign o_c0_bresp = i_core_rsp[0].b.resp;
  assign o_c0_arready = i_core_rsp[0].ar_ready & i_port_rst_n;
  assign o_c0_rvalid = i_core_rsp[0].r_valid & i_port_rst_n;
  assign o_c0_rid = i_core_rsp[0].r.id;
  assign o_c0_rdata = i_core_rsp[0].r.data;
  assign o_c0_rresp = i_core_rsp[0].r.resp;
  assign o_c0_rlast = i_core_rsp[0].r.last;
  assign o_c0_tcm_ready = i_core_tcm[0].ready & i_port_rst_n;
  assign o_c0_tcm_rdata = i_core_tcm[0].rdata;
  assign o_c0_tcm_err = i_core_tcm[0].err & i_port_rst_n;
  assign o_c0_irq = i_core_irq[0] & {NUM_IRQ{i_port_rst_n}};
  assign o_c0_dbg_req = i_core_dbg_req[0] & i_port_rst_n;
  assign o_c0_irq_hold = i_core_irq_hold[0] & i_port_rst_n;
  assign o_c0_halt_req = i_core_halt_req[0] & i_port_rst_n;
  assign o_c0_resume = i_core_resume[0] & i_port_rst_n;
  assign o_c0_rst_n = i_core_rst_n[0] & i_port_rst_n;
  assign o_c0_save_req = i_core_save_req[0] & i_port_rst_n;
  assign o_c0_save_ready = i_core_save_ready[0] & i_port_rst_n;
  assign o_c0_rest_valid = i_core_rest[0].valid & i_port_rst_n;
  assign o_c0_rest_data = i_core_rest[0].data;
  assign o_c0_rest_last = i_core_rest[0].last;

  // Core 1 outputs
  assign o_core_out[1].axi.aw.id = i_c1_awid;
  assign o_core_out[1].axi.aw.addr = i_c1_awaddr;
  assign o_core_out[1].axi.aw.len = i_c1_awlen;
  assign o_core_out[1].axi.aw.size = i_c1_awsize;
  assign o_core_out[1].axi.aw.burst = i_c1_awburst;
  assign o_core_out[1].axi.aw.lock = i_c1_awlock;
  assign o_core_out[1].axi.aw.cache = i_c1_awcache;
  assign o_core_out[1].axi.aw.prot = i_c1_awprot;
  assign o_core_out[1].axi.aw.qos = i_c1_awqos;
  assign o_core_out[1].axi.aw_valid = i_c1_awvalid;
  assign o_core_out[1].axi.w.data = i_c1_wdata;
  assign o_core_out[1].axi.w.strb = i_c1_wstrb;
  assign o_core_out[1].axi.w.last = i_c1_wlast;
  assign o_core_out[1].axi.w_valid = i_c1_wvalid;
  assign o_core_out[1].axi.b_ready = i_c1_bready;
  assign o_core_out[1].axi.ar.id = i_c1_arid;
  assign o_core_out[1].axi.ar.addr = i_c1_araddr;
  assign o_core_out[1].axi.ar.len = i_c1_arlen;
  assign o_core_out[1].axi.ar.size = i_c1_arsize;
  assign o_core_out[1].axi.ar.burst = i_c1_arburst;
  assign o_core_out[1].axi.ar.lock = i_c1_arlock;
  assign o_core_out[1].axi.ar.cache = i_c1_arcache;
  assign o_core_out[1].axi.ar.prot = i_c1_arprot;
  assign o_core_out[1].axi.ar.qos = i_c1_arqos;
  assign o_core_out[1].axi.ar_valid = i_c1_arvalid;
  assign o_core_out[1].axi.r_ready = i_c1_rready;
  assign o_core_out[1].tcm.req = i_c1_tcm_req;
  assign o_core_out[1].tcm.we = i_c1_tcm_we;
  assign o_core_out[1].tcm.addr = i_c1_tcm_addr;
  assign o_core_out[1].tcm.wdata = i_c1_tcm_wdata;
  assign o_core_out[1].tcm.wstrb = i_c1_tcm_wstrb;
  assign o_core_out[1].halted = i_c1_halted;
  assign o_core_out[1].save.valid = i_c1_save_valid;
  assign o_core_out[1].save.data = i_c1_save_data;
  assign o_core_out[1].save.last = i_c1_save_last;
  assign o_core_out[1].rest_ready = i_c1_rest_ready;
  assign o_core_out[1].cop = i_core_cop[1];
  assign o_soc_irq[1] = i_c1_irq_in;
  assign o_soc_dbg_req[1] = i_c1_dbg_req_in;

  // Core 1 inputs
  assign o_c1_awready = i_core_rsp[1].aw_ready & i_port_rst_n;
  assign o_c1_wready = i_core_rsp[1].w_ready & i_port_rst_n;
  assign o_c1_bvalid = i_core_rsp[1].b_valid & i_port_rst_n;
  assign o_c1_bid = i_core_rsp[1].b.id;
  assign o_c1_bresp = i_core_rsp[1].b.resp;
  assign o_c1_arready = i_core_rsp[1].ar_ready & i_port_rst_n;
  assign o_c1_rvalid = i_core_rsp[1].r_valid & i_port_rst_n;
  assign o_c1_rid = i_core_rsp[1].r.id;
  assign o_c1_rdata = i_core_rsp[1].r.data;
  assign o_c1_rresp = i_core_rsp[1].r.resp;
  assign o_c1_rlast = i_core_rsp[1].r.last;
  assign o_c1_tcm_ready = i_core_tcm[1].ready & i_port_rst_n;
  assign o_c1_tcm_rdata = i_core_tcm[1].rdata;
  assign o_c1_tcm_err = i_core_tcm[1].err & i_port_rst_n;
  assign o_c1_irq = i_core_irq[1] & {NUM_IRQ{i_port_rst_n}};
  assign o_c1_dbg_req = i_core_dbg_req[1] & i_port_rst_n;
  assign o_c1_irq_hold = i_core_irq_hold[1] & i_port_rst_n;
  assign o_c1_halt_req = i_core_halt_req[1] & i_port_rst_n;
  assign o_c1_resume = i_core_resume[1] & i_port_rst_n;
  assign o_c1_rst_n = i_core_rst_n[1] & i_port_rst_n;
  assign o_c1_save_req = i_core_save_req[1] & i_port_rst_n;
  assign o_c1_save_ready = i_core_save_ready[1] & i_port_rst_n;
  assign o_c1_rest_valid = i_core_rest[1].valid & i_port_rst_n;
  assign o_c1_rest_data = i_core_rest[1].data;
  assign o_c1_rest_last = i_core_rest[1].last;

  // ==========================================================================
  // Core 2 ports
  // ==========================================================================
  if (CORES == 3) begin : g_core2
    // Core 2 outputs
    assign o_core_out[2].axi.aw.id = i_c2_awid;
    assign o_core_out[2].axi.aw.addr = i_c2_awaddr;
    assign o_core_out[2].axi.aw.len = i_c2_awlen;
    assign o_core_out[2].axi.aw.size = i_c2_awsize;
    assign o_core_out[2].axi.aw.burst = i_c2_awburst;
    assign o_core_out[2].axi.aw.lock = i_c2_awlock;
    assign o_core_out[2].axi.aw.cache = i_c2_awcache;
    assign o_core_out[2].axi.aw.prot = i_c2_awprot;
    assign o_core_out[2].axi.aw.qos = i_c2_awqos;
    assign o_core_out[2].axi.aw_valid = i_c2_awvalid;
    assign o_core_out[2].axi.w.data = i_c2_wdata;
    assign o_core_out[2].axi.w.strb = i_c2_wstrb;
    assign o_core_out[2].axi.w.last = i_c2_wlast;
    assign o_core_out[2].axi.w_valid = i_c2_wvalid;
    assign o_core_out[2].axi.b_ready = i_c2_bready;
    assign o_core_out[2].axi.ar.id = i_c2_arid;
    assign o_core_out[2].axi.ar.addr = i_c2_araddr;
    assign o_core_out[2].axi.ar.len = i_c2_arlen;
    assign o_core_out[2].axi.ar.size = i_c2_arsize;
    assign o_core_out[2].axi.ar.burst = i_c2_arburst;
    assign o_core_out[2].axi.ar.lock = i_c2_arlock;
    assign o_core_out[2].axi.ar.cache = i_c2_arcache;
    assign o_core_out[2].axi.ar.prot = i_c2_arprot;
    assign o_core_out[2].axi.ar.qos = i_c2_arqos;
    assign o_core_out[2].axi.ar_valid = i_c2_arvalid;
    assign o_core_out[2].axi.r_ready = i_c2_rready;
    assign o_core_out[2].tcm.req = i_c2_tcm_req;
    assign o_core_out[2].tcm.we = i_c2_tcm_we;
    assign o_core_out[2].tcm.addr = i_c2_tcm_addr;
    assign o_core_out[2].tcm.wdata = i_c2_tcm_wdata;
    assign o_core_out[2].tcm.wstrb = i_c2_tcm_wstrb;
    assign o_core_out[2].halted = i_c2_halted;
    assign o_core_out[2].save.valid = i_c2_save_valid;
    assign o_core_out[2].save.data = i_c2_save_data;
    assign o_core_out[2].save.last = i_c2_save_last;
    assign o_core_out[2].rest_ready = i_c2_rest_ready;
    assign o_core_out[2].cop = i_core_cop[2];

    // Core 2 inputs
    assign o_c2_awready = i_core_rsp[2].aw_ready & i_port_rst_n;
    assign o_c2_wready = i_core_rsp[2].w_ready & i_port_rst_n;
    assign o_c2_bvalid = i_core_rsp[2].b_valid & i_port_rst_n;
    assign o_c2_bid = i_core_rsp[2].b.id;
    assign o_c2_bresp = i_core_rsp[2].b.resp;
    assign o_c2_arready = i_core_rsp[2].ar_ready & i_port_rst_n;
    assign o_c2_rvalid = i_core_rsp[2].r_valid & i_port_rst_n;
    assign o_c2_rid = i_core_rsp[2].r.id;
    assign o_c2_rdata = i_core_rsp[2].r.data;
    assign o_c2_rresp = i_core_rsp[2].r.resp;
    assign o_c2_rlast = i_core_rsp[2].r.last;
    assign o_c2_tcm_ready = i_core_tcm[2].ready & i_port_rst_n;
    assign o_c2_tcm_rdata = i_core_tcm[2].rdata;
    assign o_c2_tcm_err = i_core_tcm[2].err & i_port_rst_n;
    assign o_c2_irq = i_core_irq[2] & {NUM_IRQ{i_port_rst_n}};
    assign o_c2_dbg_req = i_core_dbg_req[2] & i_port_rst_n;
    assign o_c2_irq_hold = i_core_irq_hold[2] & i_port_rst_n;
    assign o_c2_halt_req = i_core_halt_req[2] & i_port_rst_n;
    assign o_c2_resume = i_core_resume[2] & i_port_rst_n;
    assign o_c2_rst_n = i_core_rst_n[2] & i_port_rst_n;
    assign o_c2_save_req = i_core_save_req[2] & i_port_rst_n;
    assign o_c2_save_ready = i_core_save_ready[2] & i_port_rst_n;
    assign o_c2_rest_valid = i_core_rest[2].valid & i_port_rst_n;
    assign o_c2_rest_data = i_core_rest[2].data;
    assign o_c2_rest_last = i_core_rest[2].last;
  end else begin : g_core2_tie
    // Core 2 held in reset
    assign o_c2_awready = '0;
    assign o_c2_wready = '0;
    assign o_c2_bvalid = '0;
    assign o_c2_bid = '0;
    assign o_c2_bresp = '0;
    assign o_c2_arready = '0;
    assign o_c2_rvalid = '0;
    assign o_c2_rid = '0;
    assign o_c2_rdata = '0;
    assign o_c2_rresp = '0;
    assign o_c2_rlast = '0;
    assign o_c2_tcm_ready = '0;
    assign o_c2_tcm_rdata = '0;
    assign o_c2_tcm_err = '0;
    assign o_c2_irq = '0;
    assign o_c2_dbg_req = '0;
    assign o_c2_irq_hold = '0;
    assign o_c2_halt_req = '0;
    assign o_c2_resume = '0;
    assign o_c2_rst_n = '0;
    assign o_c2_save_req = '0;
    assign o_c2_save_ready = '0;
    assign o_c2_rest_valid = '0;
    assign o_c2_rest_data = '0;
    assign o_c2_rest_last = '0;
  end

  // ==========================================================================
  // System ports
  // ==========================================================================

  // System port 0
  assign o_s0_awid = i_sys_req[0].aw.id;
  assign o_s0_awaddr = i_sys_req[0].aw.addr;
  assign o_s0_awlen = i_sys_req[0].aw.len;
  assign o_s0_awsize = i_sys_req[0].aw.size;
  assign o_s0_awburst = i_sys_req[0].aw.burst;
  assign o_s0_awlock = i_sys_req[0].aw.lock;
  assign o_s0_awcache = i_sys_req[0].aw.cache;
  assign o_s0_awprot = i_sys_req[0].aw.prot;
  assign o_s0_awqos = i_sys_req[0].aw.qos;
  assign o_s0_awvalid = i_sys_req[0].aw_valid & i_port_rst_n;
  assign o_sys_rsp[0].aw_ready = i_s0_awready;
  assign o_s0_arid = i_sys_req[0].ar.id;
  assign o_s0_araddr = i_sys_req[0].ar.addr;
  assign o_s0_arlen = i_sys_req[0].ar.len;
  assign o_s0_arsize = i_sys_req[0].ar.size;
  assign o_s0_arburst = i_sys_req[0].ar.burst;
  assign o_s0_arlock = i_sys_req[0].ar.lock;
  assign o_s0_arcache = i_sys_req[0].ar.cache;
  assign o_s0_arprot = i_sys_req[0].ar.prot;
  assign o_s0_arqos = i_sys_req[0].ar.qos;
  assign o_s0_arvalid = i_sys_req[0].ar_valid & i_port_rst_n;
  assign o_sys_rsp[0].ar_ready = i_s0_arready;
  assign o_s0_wvalid = i_sys_req[0].w_valid & i_port_rst_n;
  assign o_s0_wdata = i_sys_req[0].w.data;
  assign o_s0_wstrb = i_sys_req[0].w.strb;
  assign o_s0_wlast = i_sys_req[0].w.last;
  assign o_s0_bready = i_sys_req[0].b_ready & i_port_rst_n;
  assign o_s0_rready = i_sys_req[0].r_ready & i_port_rst_n;
  assign o_sys_rsp[0].w_ready = i_s0_wready;
  assign o_sys_rsp[0].b_valid = i_s0_bvalid;
  assign o_sys_rsp[0].b.id = i_s0_bid;
  assign o_sys_rsp[0].b.resp = i_s0_bresp;
  assign o_sys_rsp[0].r_valid = i_s0_rvalid;
  assign o_sys_rsp[0].r.id = i_s0_rid;
  assign o_sys_rsp[0].r.data = i_s0_rdata;
  assign o_sys_rsp[0].r.resp = i_s0_rresp;
  assign o_sys_rsp[0].r.last = i_s0_rlast;

  // System port 1
  assign o_s1_awid = i_sys_req[1].aw.id;
  assign o_s1_awaddr = i_sys_req[1].aw.addr;
  assign o_s1_awlen = i_sys_req[1].aw.len;
  assign o_s1_awsize = i_sys_req[1].aw.size;
  assign o_s1_awburst = i_sys_req[1].aw.burst;
  assign o_s1_awlock = i_sys_req[1].aw.lock;
  assign o_s1_awcache = i_sys_req[1].aw.cache;
  assign o_s1_awprot = i_sys_req[1].aw.prot;
  assign o_s1_awqos = i_sys_req[1].aw.qos;
  assign o_s1_awvalid = i_sys_req[1].aw_valid & i_port_rst_n;
  assign o_sys_rsp[1].aw_ready = i_s1_awready;
  assign o_s1_arid = i_sys_req[1].ar.id;
  assign o_s1_araddr = i_sys_req[1].ar.addr;
  assign o_s1_arlen = i_sys_req[1].ar.len;
  assign o_s1_arsize = i_sys_req[1].ar.size;
  assign o_s1_arburst = i_sys_req[1].ar.burst;
  assign o_s1_arlock = i_sys_req[1].ar.lock;
  assign o_s1_arcache = i_sys_req[1].ar.cache;
  assign o_s1_arprot = i_sys_req[1].ar.prot;
  assign o_s1_arqos = i_sys_req[1].ar.qos;
  assign o_s1_arvalid = i_sys_req[1].ar_valid & i_port_rst_n;
  assign o_sys_rsp[1].ar_ready = i_s1_arready;
  assign o_s1_wvalid = i_sys_req[1].w_valid & i_port_rst_n;
  assign o_s1_wdata = i_sys_req[1].w.data;
  assign o_s1_wstrb = i_sys_req[1].w.strb;
  assign o_s1_wlast = i_sys_req[1].w.last;
  assign o_s1_bready = i_sys_req[1].b_ready & i_port_rst_n;
  assign o_s1_rready = i_sys_req[1].r_ready & i_port_rst_n;
  assign o_sys_rsp[1].w_ready = i_s1_wready;
  assign o_sys_rsp[1].b_valid = i_s1_bvalid;
  assign o_sys_rsp[1].b.id = i_s1_bid;
  assign o_sys_rsp[1].b.resp = i_s1_bresp;
  assign o_sys_rsp[1].r_valid = i_s1_rvalid;
  assign o_sys_rsp[1].r.id = i_s1_rid;
  assign o_sys_rsp[1].r.data = i_s1_rdata;
  assign o_sys_rsp[1].r.resp = i_s1_rresp;
  assign o_sys_rsp[1].r.last = i_s1_rlast;


endmodule

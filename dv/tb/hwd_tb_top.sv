// ============================================================================
// hwd_tb_top.sv  Testbench wrapper with fault-campaign force points
// ============================================================================

module hwd_tb_top
  import hwd_pkg::*;
#(
    parameter int CORES = 2
) (
    // Clocks and resets
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_ref_clk,
    input  logic                     i_ref_rst_n,
    // Core 0 AXI4 subordinate
    input  logic                     i_c0_awvalid,
    output logic                     o_c0_awready,
    input  logic [     AXI_ID_W-1:0] i_c0_awid,
    input  logic [   AXI_ADDR_W-1:0] i_c0_awaddr,
    input  logic [    AXI_LEN_W-1:0] i_c0_awlen,
    input  logic [              2:0] i_c0_awsize,
    input  logic [              1:0] i_c0_awburst,
    input  logic                     i_c0_awlock,
    input  logic [              3:0] i_c0_awcache,
    input  logic [              2:0] i_c0_awprot,
    input  logic [              3:0] i_c0_awqos,
    input  logic                     i_c0_wvalid,
    output logic                     o_c0_wready,
    input  logic [   AXI_DATA_W-1:0] i_c0_wdata,
    input  logic [   AXI_STRB_W-1:0] i_c0_wstrb,
    input  logic                     i_c0_wlast,
    output logic                     o_c0_bvalid,
    input  logic                     i_c0_bready,
    output logic [     AXI_ID_W-1:0] o_c0_bid,
    output logic [              1:0] o_c0_bresp,
    input  logic                     i_c0_arvalid,
    output logic                     o_c0_arready,
    input  logic [     AXI_ID_W-1:0] i_c0_arid,
    input  logic [   AXI_ADDR_W-1:0] i_c0_araddr,
    input  logic [    AXI_LEN_W-1:0] i_c0_arlen,
    input  logic [              2:0] i_c0_arsize,
    input  logic [              1:0] i_c0_arburst,
    input  logic                     i_c0_arlock,
    input  logic [              3:0] i_c0_arcache,
    input  logic [              2:0] i_c0_arprot,
    input  logic [              3:0] i_c0_arqos,
    output logic                     o_c0_rvalid,
    input  logic                     i_c0_rready,
    output logic [     AXI_ID_W-1:0] o_c0_rid,
    output logic [   AXI_DATA_W-1:0] o_c0_rdata,
    output logic [              1:0] o_c0_rresp,
    output logic                     o_c0_rlast,
    // Core 0 TCM port
    input  logic                     i_c0_tcm_req,
    input  logic                     i_c0_tcm_we,
    input  logic [   TCM_ADDR_W-1:0] i_c0_tcm_addr,
    input  logic [   TCM_DATA_W-1:0] i_c0_tcm_wdata,
    input  logic [   TCM_STRB_W-1:0] i_c0_tcm_wstrb,
    output logic                     o_c0_tcm_ready,
    output logic [   TCM_DATA_W-1:0] o_c0_tcm_rdata,
    output logic                     o_c0_tcm_err,
    // Core 0 interrupts and control
    input  logic [      NUM_IRQ-1:0] i_c0_irq_in,
    output logic [      NUM_IRQ-1:0] o_c0_irq,
    input  logic                     i_c0_dbg_req_in,
    output logic                     o_c0_dbg_req,
    output logic                     o_c0_irq_hold,
    output logic                     o_c0_halt_req,
    input  logic                     i_c0_halted,
    output logic                     o_c0_resume,
    output logic                     o_c0_rst_n,
    // Core 0 state save and restore
    output logic                     o_c0_save_req,
    input  logic                     i_c0_save_valid,
    output logic                     o_c0_save_ready,
    input  logic [             63:0] i_c0_save_data,
    input  logic                     i_c0_save_last,
    output logic                     o_c0_rest_valid,
    input  logic                     i_c0_rest_ready,
    output logic [             63:0] o_c0_rest_data,
    output logic                     o_c0_rest_last,
    // Core 1 AXI4 subordinate
    input  logic                     i_c1_awvalid,
    output logic                     o_c1_awready,
    input  logic [     AXI_ID_W-1:0] i_c1_awid,
    input  logic [   AXI_ADDR_W-1:0] i_c1_awaddr,
    input  logic [    AXI_LEN_W-1:0] i_c1_awlen,
    input  logic [              2:0] i_c1_awsize,
    input  logic [              1:0] i_c1_awburst,
    input  logic                     i_c1_awlock,
    input  logic [              3:0] i_c1_awcache,
    input  logic [              2:0] i_c1_awprot,
    input  logic [              3:0] i_c1_awqos,
    input  logic                     i_c1_wvalid,
    output logic                     o_c1_wready,
    input  logic [   AXI_DATA_W-1:0] i_c1_wdata,
    input  logic [   AXI_STRB_W-1:0] i_c1_wstrb,
    input  logic                     i_c1_wlast,
    output logic                     o_c1_bvalid,
    input  logic                     i_c1_bready,
    output logic [     AXI_ID_W-1:0] o_c1_bid,
    output logic [              1:0] o_c1_bresp,
    input  logic                     i_c1_arvalid,
    output logic                     o_c1_arready,
    input  logic [     AXI_ID_W-1:0] i_c1_arid,
    input  logic [   AXI_ADDR_W-1:0] i_c1_araddr,
    input  logic [    AXI_LEN_W-1:0] i_c1_arlen,
    input  logic [              2:0] i_c1_arsize,
    input  logic [              1:0] i_c1_arburst,
    input  logic                     i_c1_arlock,
    input  logic [              3:0] i_c1_arcache,
    input  logic [              2:0] i_c1_arprot,
    input  logic [              3:0] i_c1_arqos,
    output logic                     o_c1_rvalid,
    input  logic                     i_c1_rready,
    output logic [     AXI_ID_W-1:0] o_c1_rid,
    output logic [   AXI_DATA_W-1:0] o_c1_rdata,
    output logic [              1:0] o_c1_rresp,
    output logic                     o_c1_rlast,
    // Core 1 TCM port
    input  logic                     i_c1_tcm_req,
    input  logic                     i_c1_tcm_we,
    input  logic [   TCM_ADDR_W-1:0] i_c1_tcm_addr,
    input  logic [   TCM_DATA_W-1:0] i_c1_tcm_wdata,
    input  logic [   TCM_STRB_W-1:0] i_c1_tcm_wstrb,
    output logic                     o_c1_tcm_ready,
    output logic [   TCM_DATA_W-1:0] o_c1_tcm_rdata,
    output logic                     o_c1_tcm_err,
    // Core 1 interrupts and control
    input  logic [      NUM_IRQ-1:0] i_c1_irq_in,
    output logic [      NUM_IRQ-1:0] o_c1_irq,
    input  logic                     i_c1_dbg_req_in,
    output logic                     o_c1_dbg_req,
    output logic                     o_c1_irq_hold,
    output logic                     o_c1_halt_req,
    input  logic                     i_c1_halted,
    output logic                     o_c1_resume,
    output logic                     o_c1_rst_n,
    // Core 1 state save and restore
    output logic                     o_c1_save_req,
    input  logic                     i_c1_save_valid,
    output logic                     o_c1_save_ready,
    input  logic [             63:0] i_c1_save_data,
    input  logic                     i_c1_save_last,
    output logic                     o_c1_rest_valid,
    input  logic                     i_c1_rest_ready,
    output logic [             63:0] o_c1_rest_data,
    output logic                     o_c1_rest_last,
    // Core 2 AXI4 subordinate
    input  logic                     i_c2_awvalid,
    output logic                     o_c2_awready,
    input  logic [     AXI_ID_W-1:0] i_c2_awid,
    input  logic [   AXI_ADDR_W-1:0] i_c2_awaddr,
    input  logic [    AXI_LEN_W-1:0] i_c2_awlen,
    input  logic [              2:0] i_c2_awsize,
    input  logic [              1:0] i_c2_awburst,
    input  logic                     i_c2_awlock,
    input  logic [              3:0] i_c2_awcache,
    input  logic [              2:0] i_c2_awprot,
    input  logic [              3:0] i_c2_awqos,
    input  logic                     i_c2_wvalid,
    output logic                     o_c2_wready,
    input  logic [   AXI_DATA_W-1:0] i_c2_wdata,
    input  logic [   AXI_STRB_W-1:0] i_c2_wstrb,
    input  logic                     i_c2_wlast,
    output logic                     o_c2_bvalid,
    input  logic                     i_c2_bready,
    output logic [     AXI_ID_W-1:0] o_c2_bid,
    output logic [              1:0] o_c2_bresp,
    input  logic                     i_c2_arvalid,
    output logic                     o_c2_arready,
    input  logic [     AXI_ID_W-1:0] i_c2_arid,
    input  logic [   AXI_ADDR_W-1:0] i_c2_araddr,
    input  logic [    AXI_LEN_W-1:0] i_c2_arlen,
    input  logic [              2:0] i_c2_arsize,
    input  logic [              1:0] i_c2_arburst,
    input  logic                     i_c2_arlock,
    input  logic [              3:0] i_c2_arcache,
    input  logic [              2:0] i_c2_arprot,
    input  logic [              3:0] i_c2_arqos,
    output logic                     o_c2_rvalid,
    input  logic                     i_c2_rready,
    output logic [     AXI_ID_W-1:0] o_c2_rid,
    output logic [   AXI_DATA_W-1:0] o_c2_rdata,
    output logic [              1:0] o_c2_rresp,
    output logic                     o_c2_rlast,
    // Core 2 TCM port
    input  logic                     i_c2_tcm_req,
    input  logic                     i_c2_tcm_we,
    input  logic [   TCM_ADDR_W-1:0] i_c2_tcm_addr,
    input  logic [   TCM_DATA_W-1:0] i_c2_tcm_wdata,
    input  logic [   TCM_STRB_W-1:0] i_c2_tcm_wstrb,
    output logic                     o_c2_tcm_ready,
    output logic [   TCM_DATA_W-1:0] o_c2_tcm_rdata,
    output logic                     o_c2_tcm_err,
    // Core 2 interrupts and control
    input  logic [      NUM_IRQ-1:0] i_c2_irq_in,
    output logic [      NUM_IRQ-1:0] o_c2_irq,
    input  logic                     i_c2_dbg_req_in,
    output logic                     o_c2_dbg_req,
    output logic                     o_c2_irq_hold,
    output logic                     o_c2_halt_req,
    input  logic                     i_c2_halted,
    output logic                     o_c2_resume,
    output logic                     o_c2_rst_n,
    // Core 2 state save and restore
    output logic                     o_c2_save_req,
    input  logic                     i_c2_save_valid,
    output logic                     o_c2_save_ready,
    input  logic [             63:0] i_c2_save_data,
    input  logic                     i_c2_save_last,
    output logic                     o_c2_rest_valid,
    input  logic                     i_c2_rest_ready,
    output logic [             63:0] o_c2_rest_data,
    output logic                     o_c2_rest_last,
    // System AXI4 manager 0
    output logic                     o_s0_awvalid,
    input  logic                     i_s0_awready,
    output logic [     AXI_ID_W-1:0] o_s0_awid,
    output logic [   AXI_ADDR_W-1:0] o_s0_awaddr,
    output logic [    AXI_LEN_W-1:0] o_s0_awlen,
    output logic [              2:0] o_s0_awsize,
    output logic [              1:0] o_s0_awburst,
    output logic                     o_s0_awlock,
    output logic [              3:0] o_s0_awcache,
    output logic [              2:0] o_s0_awprot,
    output logic [              3:0] o_s0_awqos,
    output logic                     o_s0_wvalid,
    input  logic                     i_s0_wready,
    output logic [   AXI_DATA_W-1:0] o_s0_wdata,
    output logic [   AXI_STRB_W-1:0] o_s0_wstrb,
    output logic                     o_s0_wlast,
    input  logic                     i_s0_bvalid,
    output logic                     o_s0_bready,
    input  logic [     AXI_ID_W-1:0] i_s0_bid,
    input  logic [              1:0] i_s0_bresp,
    output logic                     o_s0_arvalid,
    input  logic                     i_s0_arready,
    output logic [     AXI_ID_W-1:0] o_s0_arid,
    output logic [   AXI_ADDR_W-1:0] o_s0_araddr,
    output logic [    AXI_LEN_W-1:0] o_s0_arlen,
    output logic [              2:0] o_s0_arsize,
    output logic [              1:0] o_s0_arburst,
    output logic                     o_s0_arlock,
    output logic [              3:0] o_s0_arcache,
    output logic [              2:0] o_s0_arprot,
    output logic [              3:0] o_s0_arqos,
    input  logic                     i_s0_rvalid,
    output logic                     o_s0_rready,
    input  logic [     AXI_ID_W-1:0] i_s0_rid,
    input  logic [   AXI_DATA_W-1:0] i_s0_rdata,
    input  logic [              1:0] i_s0_rresp,
    input  logic                     i_s0_rlast,
    // System AXI4 manager 1
    output logic                     o_s1_awvalid,
    input  logic                     i_s1_awready,
    output logic [     AXI_ID_W-1:0] o_s1_awid,
    output logic [   AXI_ADDR_W-1:0] o_s1_awaddr,
    output logic [    AXI_LEN_W-1:0] o_s1_awlen,
    output logic [              2:0] o_s1_awsize,
    output logic [              1:0] o_s1_awburst,
    output logic                     o_s1_awlock,
    output logic [              3:0] o_s1_awcache,
    output logic [              2:0] o_s1_awprot,
    output logic [              3:0] o_s1_awqos,
    output logic                     o_s1_wvalid,
    input  logic                     i_s1_wready,
    output logic [   AXI_DATA_W-1:0] o_s1_wdata,
    output logic [   AXI_STRB_W-1:0] o_s1_wstrb,
    output logic                     o_s1_wlast,
    input  logic                     i_s1_bvalid,
    output logic                     o_s1_bready,
    input  logic [     AXI_ID_W-1:0] i_s1_bid,
    input  logic [              1:0] i_s1_bresp,
    output logic                     o_s1_arvalid,
    input  logic                     i_s1_arready,
    output logic [     AXI_ID_W-1:0] o_s1_arid,
    output logic [   AXI_ADDR_W-1:0] o_s1_araddr,
    output logic [    AXI_LEN_W-1:0] o_s1_arlen,
    output logic [              2:0] o_s1_arsize,
    output logic [              1:0] o_s1_arburst,
    output logic                     o_s1_arlock,
    output logic [              3:0] o_s1_arcache,
    output logic [              2:0] o_s1_arprot,
    output logic [              3:0] o_s1_arqos,
    input  logic                     i_s1_rvalid,
    output logic                     o_s1_rready,
    input  logic [     AXI_ID_W-1:0] i_s1_rid,
    input  logic [   AXI_DATA_W-1:0] i_s1_rdata,
    input  logic [              1:0] i_s1_rresp,
    input  logic                     i_s1_rlast,
    // Core 0 coprocessor port
    input  logic                     i_c0_cop_valid,
    output logic                     o_c0_cop_ready,
    input  logic [              7:0] i_c0_cop_op,
    input  logic [              2:0] i_c0_cop_tag,
    input  logic [             63:0] i_c0_cop_src_a,
    input  logic [             63:0] i_c0_cop_src_b,
    output logic                     o_c0_cop_rvalid,
    input  logic                     i_c0_cop_rready,
    output logic [              2:0] o_c0_cop_rtag,
    output logic [             63:0] o_c0_cop_rdata,
    output logic                     o_c0_cop_rerr,
    // Core 1 coprocessor port
    input  logic                     i_c1_cop_valid,
    output logic                     o_c1_cop_ready,
    input  logic [              7:0] i_c1_cop_op,
    input  logic [              2:0] i_c1_cop_tag,
    input  logic [             63:0] i_c1_cop_src_a,
    input  logic [             63:0] i_c1_cop_src_b,
    output logic                     o_c1_cop_rvalid,
    input  logic                     i_c1_cop_rready,
    output logic [              2:0] o_c1_cop_rtag,
    output logic [             63:0] o_c1_cop_rdata,
    output logic                     o_c1_cop_rerr,
    // Core 2 coprocessor port
    input  logic                     i_c2_cop_valid,
    output logic                     o_c2_cop_ready,
    input  logic [              7:0] i_c2_cop_op,
    input  logic [              2:0] i_c2_cop_tag,
    input  logic [             63:0] i_c2_cop_src_a,
    input  logic [             63:0] i_c2_cop_src_b,
    output logic                     o_c2_cop_rvalid,
    input  logic                     i_c2_cop_rready,
    output logic [              2:0] o_c2_cop_rtag,
    output logic [             63:0] o_c2_cop_rdata,
    output logic                     o_c2_cop_rerr,
    // Coprocessor 0
    output logic                     o_cp0_rst_n,
    output logic                     o_cp0_valid,
    input  logic                     i_cp0_ready,
    output logic [              7:0] o_cp0_op,
    output logic [              2:0] o_cp0_tag,
    output logic [             63:0] o_cp0_src_a,
    output logic [             63:0] o_cp0_src_b,
    input  logic                     i_cp0_rvalid,
    output logic                     o_cp0_rready,
    input  logic [              2:0] i_cp0_rtag,
    input  logic [             63:0] i_cp0_rdata,
    input  logic                     i_cp0_rerr,
    // Coprocessor 1
    output logic                     o_cp1_rst_n,
    output logic                     o_cp1_valid,
    input  logic                     i_cp1_ready,
    output logic [              7:0] o_cp1_op,
    output logic [              2:0] o_cp1_tag,
    output logic [             63:0] o_cp1_src_a,
    output logic [             63:0] o_cp1_src_b,
    input  logic                     i_cp1_rvalid,
    output logic                     o_cp1_rready,
    input  logic [              2:0] i_cp1_rtag,
    input  logic [             63:0] i_cp1_rdata,
    input  logic                     i_cp1_rerr,
    // Coprocessor 2
    output logic                     o_cp2_rst_n,
    output logic                     o_cp2_valid,
    input  logic                     i_cp2_ready,
    output logic [              7:0] o_cp2_op,
    output logic [              2:0] o_cp2_tag,
    output logic [             63:0] o_cp2_src_a,
    output logic [             63:0] o_cp2_src_b,
    input  logic                     i_cp2_rvalid,
    output logic                     o_cp2_rready,
    input  logic [              2:0] i_cp2_rtag,
    input  logic [             63:0] i_cp2_rdata,
    input  logic                     i_cp2_rerr,
    // APB4 configuration port
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    input  logic [   APB_ADDR_W-1:0] i_paddr,
    input  logic [   APB_DATA_W-1:0] i_pwdata,
    input  logic [              3:0] i_pstrb,
    input  logic [              2:0] i_pprot,
    output logic [   APB_DATA_W-1:0] o_prdata,
    output logic                     o_pready,
    output logic                     o_pslverr,
    // Alarms, interrupts and fail-safe pins
    input  logic [NUM_EXT_ALARM-1:0] i_alarm_t,
    input  logic [NUM_EXT_ALARM-1:0] i_alarm_f,
    output logic                     o_irq,
    output logic                     o_nmi,
    output logic [              1:0] o_failsafe,
    // Force points of the fault campaign
    input  logic [              1:0] i_tb_alarm_force,
    input  tr_t  [              1:0] i_tb_alarm_value,
    input  logic [              1:0] i_tb_open_force,
    input  logic [              1:0] i_tb_open_value,
    input  logic [              1:0] i_tb_seq_rst_force,
    input  logic [              1:0] i_tb_seq_rst_value,
    input  logic [              1:0] i_tb_tcm_force,
    input  logic                     i_tb_tcm_value,
    input  logic                     i_tb_tcm_partial,
    // Observed unit ports
    output tr_t  [              1:0] o_tb_alarm,
    output logic [              1:0] o_tb_open,
    output logic [              1:0] o_tb_admit,
    output logic                     o_tb_test_busy,
    output logic                     o_tb_quiesce,
    output logic                     o_tb_commit,
    output logic                     o_tb_discard,
    output logic [              1:0] o_tb_failstop,
    output logic [              3:0] o_tb_seq_state,
    output logic                     o_tb_replay,
    output logic                     o_tb_drain,
    output logic                     o_tb_resume,
    output logic [   UNDO_PTR_W-1:0] o_tb_undo_count
);

  // The netlist is built for one core count and takes no parameter.
`ifndef GATE_LEVEL
  hwd_dcls #(
      .CORES(CORES)
  ) u_dut (
`else
  hwd_dcls u_dut (
`endif
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ref_clk(i_ref_clk),
      .i_ref_rst_n(i_ref_rst_n),
      .i_c0_awvalid(i_c0_awvalid),
      .o_c0_awready(o_c0_awready),
      .i_c0_awid(i_c0_awid),
      .i_c0_awaddr(i_c0_awaddr),
      .i_c0_awlen(i_c0_awlen),
      .i_c0_awsize(i_c0_awsize),
      .i_c0_awburst(i_c0_awburst),
      .i_c0_awlock(i_c0_awlock),
      .i_c0_awcache(i_c0_awcache),
      .i_c0_awprot(i_c0_awprot),
      .i_c0_awqos(i_c0_awqos),
      .i_c0_wvalid(i_c0_wvalid),
      .o_c0_wready(o_c0_wready),
      .i_c0_wdata(i_c0_wdata),
      .i_c0_wstrb(i_c0_wstrb),
      .i_c0_wlast(i_c0_wlast),
      .o_c0_bvalid(o_c0_bvalid),
      .i_c0_bready(i_c0_bready),
      .o_c0_bid(o_c0_bid),
      .o_c0_bresp(o_c0_bresp),
      .i_c0_arvalid(i_c0_arvalid),
      .o_c0_arready(o_c0_arready),
      .i_c0_arid(i_c0_arid),
      .i_c0_araddr(i_c0_araddr),
      .i_c0_arlen(i_c0_arlen),
      .i_c0_arsize(i_c0_arsize),
      .i_c0_arburst(i_c0_arburst),
      .i_c0_arlock(i_c0_arlock),
      .i_c0_arcache(i_c0_arcache),
      .i_c0_arprot(i_c0_arprot),
      .i_c0_arqos(i_c0_arqos),
      .o_c0_rvalid(o_c0_rvalid),
      .i_c0_rready(i_c0_rready),
      .o_c0_rid(o_c0_rid),
      .o_c0_rdata(o_c0_rdata),
      .o_c0_rresp(o_c0_rresp),
      .o_c0_rlast(o_c0_rlast),
      .i_c0_tcm_req(i_c0_tcm_req),
      .i_c0_tcm_we(i_c0_tcm_we),
      .i_c0_tcm_addr(i_c0_tcm_addr),
      .i_c0_tcm_wdata(i_c0_tcm_wdata),
      .i_c0_tcm_wstrb(i_c0_tcm_wstrb),
      .o_c0_tcm_ready(o_c0_tcm_ready),
      .o_c0_tcm_rdata(o_c0_tcm_rdata),
      .o_c0_tcm_err(o_c0_tcm_err),
      .i_c0_irq_in(i_c0_irq_in),
      .o_c0_irq(o_c0_irq),
      .i_c0_dbg_req_in(i_c0_dbg_req_in),
      .o_c0_dbg_req(o_c0_dbg_req),
      .o_c0_irq_hold(o_c0_irq_hold),
      .o_c0_halt_req(o_c0_halt_req),
      .i_c0_halted(i_c0_halted),
      .o_c0_resume(o_c0_resume),
      .o_c0_rst_n(o_c0_rst_n),
      .o_c0_save_req(o_c0_save_req),
      .i_c0_save_valid(i_c0_save_valid),
      .o_c0_save_ready(o_c0_save_ready),
      .i_c0_save_data(i_c0_save_data),
      .i_c0_save_last(i_c0_save_last),
      .o_c0_rest_valid(o_c0_rest_valid),
      .i_c0_rest_ready(i_c0_rest_ready),
      .o_c0_rest_data(o_c0_rest_data),
      .o_c0_rest_last(o_c0_rest_last),
      .i_c1_awvalid(i_c1_awvalid),
      .o_c1_awready(o_c1_awready),
      .i_c1_awid(i_c1_awid),
      .i_c1_awaddr(i_c1_awaddr),
      .i_c1_awlen(i_c1_awlen),
      .i_c1_awsize(i_c1_awsize),
      .i_c1_awburst(i_c1_awburst),
      .i_c1_awlock(i_c1_awlock),
      .i_c1_awcache(i_c1_awcache),
      .i_c1_awprot(i_c1_awprot),
      .i_c1_awqos(i_c1_awqos),
      .i_c1_wvalid(i_c1_wvalid),
      .o_c1_wready(o_c1_wready),
      .i_c1_wdata(i_c1_wdata),
      .i_c1_wstrb(i_c1_wstrb),
      .i_c1_wlast(i_c1_wlast),
      .o_c1_bvalid(o_c1_bvalid),
      .i_c1_bready(i_c1_bready),
      .o_c1_bid(o_c1_bid),
      .o_c1_bresp(o_c1_bresp),
      .i_c1_arvalid(i_c1_arvalid),
      .o_c1_arready(o_c1_arready),
      .i_c1_arid(i_c1_arid),
      .i_c1_araddr(i_c1_araddr),
      .i_c1_arlen(i_c1_arlen),
      .i_c1_arsize(i_c1_arsize),
      .i_c1_arburst(i_c1_arburst),
      .i_c1_arlock(i_c1_arlock),
      .i_c1_arcache(i_c1_arcache),
      .i_c1_arprot(i_c1_arprot),
      .i_c1_arqos(i_c1_arqos),
      .o_c1_rvalid(o_c1_rvalid),
      .i_c1_rready(i_c1_rready),
      .o_c1_rid(o_c1_rid),
      .o_c1_rdata(o_c1_rdata),
      .o_c1_rresp(o_c1_rresp),
      .o_c1_rlast(o_c1_rlast),
      .i_c1_tcm_req(i_c1_tcm_req),
      .i_c1_tcm_we(i_c1_tcm_we),
      .i_c1_tcm_addr(i_c1_tcm_addr),
      .i_c1_tcm_wdata(i_c1_tcm_wdata),
      .i_c1_tcm_wstrb(i_c1_tcm_wstrb),
      .o_c1_tcm_ready(o_c1_tcm_ready),
      .o_c1_tcm_rdata(o_c1_tcm_rdata),
      .o_c1_tcm_err(o_c1_tcm_err),
      .i_c1_irq_in(i_c1_irq_in),
      .o_c1_irq(o_c1_irq),
      .i_c1_dbg_req_in(i_c1_dbg_req_in),
      .o_c1_dbg_req(o_c1_dbg_req),
      .o_c1_irq_hold(o_c1_irq_hold),
      .o_c1_halt_req(o_c1_halt_req),
      .i_c1_halted(i_c1_halted),
      .o_c1_resume(o_c1_resume),
      .o_c1_rst_n(o_c1_rst_n),
      .o_c1_save_req(o_c1_save_req),
      .i_c1_save_valid(i_c1_save_valid),
      .o_c1_save_ready(o_c1_save_ready),
      .i_c1_save_data(i_c1_save_data),
      .i_c1_save_last(i_c1_save_last),
      .o_c1_rest_valid(o_c1_rest_valid),
      .i_c1_rest_ready(i_c1_rest_ready),
      .o_c1_rest_data(o_c1_rest_data),
      .o_c1_rest_last(o_c1_rest_last),
      .i_c2_awvalid(i_c2_awvalid),
      .o_c2_awready(o_c2_awready),
      .i_c2_awid(i_c2_awid),
      .i_c2_awaddr(i_c2_awaddr),
      .i_c2_awlen(i_c2_awlen),
      .i_c2_awsize(i_c2_awsize),
      .i_c2_awburst(i_c2_awburst),
      .i_c2_awlock(i_c2_awlock),
      .i_c2_awcache(i_c2_awcache),
      .i_c2_awprot(i_c2_awprot),
      .i_c2_awqos(i_c2_awqos),
      .i_c2_wvalid(i_c2_wvalid),
      .o_c2_wready(o_c2_wready),
      .i_c2_wdata(i_c2_wdata),
      .i_c2_wstrb(i_c2_wstrb),
      .i_c2_wlast(i_c2_wlast),
      .o_c2_bvalid(o_c2_bvalid),
      .i_c2_bready(i_c2_bready),
      .o_c2_bid(o_c2_bid),
      .o_c2_bresp(o_c2_bresp),
      .i_c2_arvalid(i_c2_arvalid),
      .o_c2_arready(o_c2_arready),
      .i_c2_arid(i_c2_arid),
      .i_c2_araddr(i_c2_araddr),
      .i_c2_arlen(i_c2_arlen),
      .i_c2_arsize(i_c2_arsize),
      .i_c2_arburst(i_c2_arburst),
      .i_c2_arlock(i_c2_arlock),
      .i_c2_arcache(i_c2_arcache),
      .i_c2_arprot(i_c2_arprot),
      .i_c2_arqos(i_c2_arqos),
      .o_c2_rvalid(o_c2_rvalid),
      .i_c2_rready(i_c2_rready),
      .o_c2_rid(o_c2_rid),
      .o_c2_rdata(o_c2_rdata),
      .o_c2_rresp(o_c2_rresp),
      .o_c2_rlast(o_c2_rlast),
      .i_c2_tcm_req(i_c2_tcm_req),
      .i_c2_tcm_we(i_c2_tcm_we),
      .i_c2_tcm_addr(i_c2_tcm_addr),
      .i_c2_tcm_wdata(i_c2_tcm_wdata),
      .i_c2_tcm_wstrb(i_c2_tcm_wstrb),
      .o_c2_tcm_ready(o_c2_tcm_ready),
      .o_c2_tcm_rdata(o_c2_tcm_rdata),
      .o_c2_tcm_err(o_c2_tcm_err),
      .i_c2_irq_in(i_c2_irq_in),
      .o_c2_irq(o_c2_irq),
      .i_c2_dbg_req_in(i_c2_dbg_req_in),
      .o_c2_dbg_req(o_c2_dbg_req),
      .o_c2_irq_hold(o_c2_irq_hold),
      .o_c2_halt_req(o_c2_halt_req),
      .i_c2_halted(i_c2_halted),
      .o_c2_resume(o_c2_resume),
      .o_c2_rst_n(o_c2_rst_n),
      .o_c2_save_req(o_c2_save_req),
      .i_c2_save_valid(i_c2_save_valid),
      .o_c2_save_ready(o_c2_save_ready),
      .i_c2_save_data(i_c2_save_data),
      .i_c2_save_last(i_c2_save_last),
      .o_c2_rest_valid(o_c2_rest_valid),
      .i_c2_rest_ready(i_c2_rest_ready),
      .o_c2_rest_data(o_c2_rest_data),
      .o_c2_rest_last(o_c2_rest_last),
      .o_s0_awvalid(o_s0_awvalid),
      .i_s0_awready(i_s0_awready),
      .o_s0_awid(o_s0_awid),
      .o_s0_awaddr(o_s0_awaddr),
      .o_s0_awlen(o_s0_awlen),
      .o_s0_awsize(o_s0_awsize),
      .o_s0_awburst(o_s0_awburst),
      .o_s0_awlock(o_s0_awlock),
      .o_s0_awcache(o_s0_awcache),
      .o_s0_awprot(o_s0_awprot),
      .o_s0_awqos(o_s0_awqos),
      .o_s0_wvalid(o_s0_wvalid),
      .i_s0_wready(i_s0_wready),
      .o_s0_wdata(o_s0_wdata),
      .o_s0_wstrb(o_s0_wstrb),
      .o_s0_wlast(o_s0_wlast),
      .i_s0_bvalid(i_s0_bvalid),
      .o_s0_bready(o_s0_bready),
      .i_s0_bid(i_s0_bid),
      .i_s0_bresp(i_s0_bresp),
      .o_s0_arvalid(o_s0_arvalid),
      .i_s0_arready(i_s0_arready),
      .o_s0_arid(o_s0_arid),
      .o_s0_araddr(o_s0_araddr),
      .o_s0_arlen(o_s0_arlen),
      .o_s0_arsize(o_s0_arsize),
      .o_s0_arburst(o_s0_arburst),
      .o_s0_arlock(o_s0_arlock),
      .o_s0_arcache(o_s0_arcache),
      .o_s0_arprot(o_s0_arprot),
      .o_s0_arqos(o_s0_arqos),
      .i_s0_rvalid(i_s0_rvalid),
      .o_s0_rready(o_s0_rready),
      .i_s0_rid(i_s0_rid),
      .i_s0_rdata(i_s0_rdata),
      .i_s0_rresp(i_s0_rresp),
      .i_s0_rlast(i_s0_rlast),
      .o_s1_awvalid(o_s1_awvalid),
      .i_s1_awready(i_s1_awready),
      .o_s1_awid(o_s1_awid),
      .o_s1_awaddr(o_s1_awaddr),
      .o_s1_awlen(o_s1_awlen),
      .o_s1_awsize(o_s1_awsize),
      .o_s1_awburst(o_s1_awburst),
      .o_s1_awlock(o_s1_awlock),
      .o_s1_awcache(o_s1_awcache),
      .o_s1_awprot(o_s1_awprot),
      .o_s1_awqos(o_s1_awqos),
      .o_s1_wvalid(o_s1_wvalid),
      .i_s1_wready(i_s1_wready),
      .o_s1_wdata(o_s1_wdata),
      .o_s1_wstrb(o_s1_wstrb),
      .o_s1_wlast(o_s1_wlast),
      .i_s1_bvalid(i_s1_bvalid),
      .o_s1_bready(o_s1_bready),
      .i_s1_bid(i_s1_bid),
      .i_s1_bresp(i_s1_bresp),
      .o_s1_arvalid(o_s1_arvalid),
      .i_s1_arready(i_s1_arready),
      .o_s1_arid(o_s1_arid),
      .o_s1_araddr(o_s1_araddr),
      .o_s1_arlen(o_s1_arlen),
      .o_s1_arsize(o_s1_arsize),
      .o_s1_arburst(o_s1_arburst),
      .o_s1_arlock(o_s1_arlock),
      .o_s1_arcache(o_s1_arcache),
      .o_s1_arprot(o_s1_arprot),
      .o_s1_arqos(o_s1_arqos),
      .i_s1_rvalid(i_s1_rvalid),
      .o_s1_rready(o_s1_rready),
      .i_s1_rid(i_s1_rid),
      .i_s1_rdata(i_s1_rdata),
      .i_s1_rresp(i_s1_rresp),
      .i_s1_rlast(i_s1_rlast),
      .i_c0_cop_valid(i_c0_cop_valid),
      .o_c0_cop_ready(o_c0_cop_ready),
      .i_c0_cop_op(i_c0_cop_op),
      .i_c0_cop_tag(i_c0_cop_tag),
      .i_c0_cop_src_a(i_c0_cop_src_a),
      .i_c0_cop_src_b(i_c0_cop_src_b),
      .o_c0_cop_rvalid(o_c0_cop_rvalid),
      .i_c0_cop_rready(i_c0_cop_rready),
      .o_c0_cop_rtag(o_c0_cop_rtag),
      .o_c0_cop_rdata(o_c0_cop_rdata),
      .o_c0_cop_rerr(o_c0_cop_rerr),
      .i_c1_cop_valid(i_c1_cop_valid),
      .o_c1_cop_ready(o_c1_cop_ready),
      .i_c1_cop_op(i_c1_cop_op),
      .i_c1_cop_tag(i_c1_cop_tag),
      .i_c1_cop_src_a(i_c1_cop_src_a),
      .i_c1_cop_src_b(i_c1_cop_src_b),
      .o_c1_cop_rvalid(o_c1_cop_rvalid),
      .i_c1_cop_rready(i_c1_cop_rready),
      .o_c1_cop_rtag(o_c1_cop_rtag),
      .o_c1_cop_rdata(o_c1_cop_rdata),
      .o_c1_cop_rerr(o_c1_cop_rerr),
      .i_c2_cop_valid(i_c2_cop_valid),
      .o_c2_cop_ready(o_c2_cop_ready),
      .i_c2_cop_op(i_c2_cop_op),
      .i_c2_cop_tag(i_c2_cop_tag),
      .i_c2_cop_src_a(i_c2_cop_src_a),
      .i_c2_cop_src_b(i_c2_cop_src_b),
      .o_c2_cop_rvalid(o_c2_cop_rvalid),
      .i_c2_cop_rready(i_c2_cop_rready),
      .o_c2_cop_rtag(o_c2_cop_rtag),
      .o_c2_cop_rdata(o_c2_cop_rdata),
      .o_c2_cop_rerr(o_c2_cop_rerr),
      .o_cp0_rst_n(o_cp0_rst_n),
      .o_cp0_valid(o_cp0_valid),
      .i_cp0_ready(i_cp0_ready),
      .o_cp0_op(o_cp0_op),
      .o_cp0_tag(o_cp0_tag),
      .o_cp0_src_a(o_cp0_src_a),
      .o_cp0_src_b(o_cp0_src_b),
      .i_cp0_rvalid(i_cp0_rvalid),
      .o_cp0_rready(o_cp0_rready),
      .i_cp0_rtag(i_cp0_rtag),
      .i_cp0_rdata(i_cp0_rdata),
      .i_cp0_rerr(i_cp0_rerr),
      .o_cp1_rst_n(o_cp1_rst_n),
      .o_cp1_valid(o_cp1_valid),
      .i_cp1_ready(i_cp1_ready),
      .o_cp1_op(o_cp1_op),
      .o_cp1_tag(o_cp1_tag),
      .o_cp1_src_a(o_cp1_src_a),
      .o_cp1_src_b(o_cp1_src_b),
      .i_cp1_rvalid(i_cp1_rvalid),
      .o_cp1_rready(o_cp1_rready),
      .i_cp1_rtag(i_cp1_rtag),
      .i_cp1_rdata(i_cp1_rdata),
      .i_cp1_rerr(i_cp1_rerr),
      .o_cp2_rst_n(o_cp2_rst_n),
      .o_cp2_valid(o_cp2_valid),
      .i_cp2_ready(i_cp2_ready),
      .o_cp2_op(o_cp2_op),
      .o_cp2_tag(o_cp2_tag),
      .o_cp2_src_a(o_cp2_src_a),
      .o_cp2_src_b(o_cp2_src_b),
      .i_cp2_rvalid(i_cp2_rvalid),
      .o_cp2_rready(o_cp2_rready),
      .i_cp2_rtag(i_cp2_rtag),
      .i_cp2_rdata(i_cp2_rdata),
      .i_cp2_rerr(i_cp2_rerr),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_prdata(o_prdata),
      .o_pready(o_pready),
      .o_pslverr(o_pslverr),
      .i_alarm_t(i_alarm_t),
      .i_alarm_f(i_alarm_f),
      .o_irq(o_irq),
      .o_nmi(o_nmi),
      .o_failsafe(o_failsafe)
  );

  // --------------------------------------------------------------------------
  // Coprocessor ports
  // --------------------------------------------------------------------------
  // Requests held with a stable payload until ready, and a zero payload
  // while a valid is low. A result to a core may stop for a self-test
  // quiesce, so it is not held. A coprocessor reset empties the buffers.
  property p_cop_hold(logic rst_n, logic valid, logic ready, logic [139:0] payload);
    @(posedge i_clk) disable iff (!i_rst_n) (valid && !ready) |=> !rst_n || (valid && $stable(
        payload
    ));
  endproperty

  property p_cop_quiet(logic valid, logic [139:0] payload);
    @(posedge i_clk) disable iff (!i_rst_n) !valid |-> payload == '0;
  endproperty

  // Each coprocessor is reset with its core
  property p_cop_reset(logic core_rst_n, logic cop_rst_n);
    @(posedge i_clk) cop_rst_n == core_rst_n;
  endproperty

  a_cp0_hold :
  assert property (p_cop_hold(
      o_cp0_rst_n, o_cp0_valid, i_cp0_ready, 140'({o_cp0_op, o_cp0_tag, o_cp0_src_a, o_cp0_src_b})
  ));
  a_cp1_hold :
  assert property (p_cop_hold(
      o_cp1_rst_n, o_cp1_valid, i_cp1_ready, 140'({o_cp1_op, o_cp1_tag, o_cp1_src_a, o_cp1_src_b})
  ));
  a_cp0_quiet :
  assert property (p_cop_quiet(o_cp0_valid, 140'({o_cp0_op, o_cp0_tag, o_cp0_src_a, o_cp0_src_b})));
  a_cp1_quiet :
  assert property (p_cop_quiet(o_cp1_valid, 140'({o_cp1_op, o_cp1_tag, o_cp1_src_a, o_cp1_src_b})));
  a_c0_cop_quiet :
  assert property (p_cop_quiet(o_c0_cop_rvalid, 140'({o_c0_cop_rtag, o_c0_cop_rdata, o_c0_cop_rerr})));
  a_c1_cop_quiet :
  assert property (p_cop_quiet(o_c1_cop_rvalid, 140'({o_c1_cop_rtag, o_c1_cop_rdata, o_c1_cop_rerr})));
  a_cp0_reset :
  assert property (p_cop_reset(o_c0_rst_n, o_cp0_rst_n));
  a_cp1_reset :
  assert property (p_cop_reset(o_c1_rst_n, o_cp1_rst_n));

  // The probes and force points below name nets inside the units, which a flat
  // netlist does not have. Under GATE_LEVEL the probes read the netlist's
  // registers instead, and nothing is forced.
`ifndef GATE_LEVEL
  // --------------------------------------------------------------------------
  // Power-up
  // --------------------------------------------------------------------------
  // The reset stage holds a random value until the first clock edge of the
  // reset, and the units' assertions take their reset from it. It starts low
  // here, so that the random state of the units in that one cycle is not
  // checked.
  initial u_dut.block_rst_n_r = 1'b0;

  // --------------------------------------------------------------------------
  // Observation
  // --------------------------------------------------------------------------
  assign o_tb_alarm      = {u_dut.u_cmp.o_alarm[1], u_dut.u_cmp.o_alarm[0]};
  assign o_tb_open       = {u_dut.u_fence.o_open[1], u_dut.u_fence.o_open[0]};
  assign o_tb_admit      = {u_dut.u_fence.o_admit[1], u_dut.u_fence.o_admit[0]};
  assign o_tb_test_busy  = u_dut.u_cmp.o_test_busy;
  assign o_tb_quiesce    = u_dut.u_rsq.o_quiesce;
  assign o_tb_commit     = u_dut.u_rsq.o_commit;
  assign o_tb_discard    = u_dut.u_rsq.o_discard;
  assign o_tb_failstop   = {u_dut.u_fcu.o_failstop[1], u_dut.u_fcu.o_failstop[0]};
  assign o_tb_seq_state  = u_dut.u_rsq.o_state;
  assign o_tb_replay     = u_dut.u_rsq.o_replay;
  assign o_tb_drain      = u_dut.u_rsq.o_drain;
  assign o_tb_resume     = u_dut.u_rsq.o_resume;
  assign o_tb_undo_count = u_dut.u_tcm.o_undo_count;

  // --------------------------------------------------------------------------
  // Stuck faults
  // --------------------------------------------------------------------------
  // Each point is forced on the net that its readers see, and released when
  // the harness clears the enable. These forces and those of the TCM write
  // data, the commit-buffer address and the self-test are compiled only
  // under HWD_TB_STUCK_POINTS, because their presence alone costs every top
  // test about a third of its processor time in the simulator.
`ifdef HWD_TB_STUCK_POINTS
  always @(*) begin
    if (i_tb_alarm_force[0]) force u_dut.u_cmp.o_alarm[0] = i_tb_alarm_value[0];
    else release u_dut.u_cmp.o_alarm[0];
    if (i_tb_alarm_force[1]) force u_dut.u_cmp.o_alarm[1] = i_tb_alarm_value[1];
    else release u_dut.u_cmp.o_alarm[1];
    if (i_tb_open_force[0]) force u_dut.u_fence.o_open[0] = i_tb_open_value[0];
    else release u_dut.u_fence.o_open[0];
    if (i_tb_open_force[1]) force u_dut.u_fence.o_open[1] = i_tb_open_value[1];
    else release u_dut.u_fence.o_open[1];
    if (i_tb_seq_rst_force[0]) force u_dut.u_rsq.u_seq0.o_core_rst_n = i_tb_seq_rst_value[0];
    else release u_dut.u_rsq.u_seq0.o_core_rst_n;
    if (i_tb_seq_rst_force[1]) force u_dut.u_rsq.u_seq1.o_core_rst_n = i_tb_seq_rst_value[1];
    else release u_dut.u_rsq.u_seq1.o_core_rst_n;
  end

  // One TCM write-data bit stuck on the data path (0) or the check path (1).
  // The partial variant holds it stuck only while the write on that path has
  // partial strobes, so that only partial stores can show it.
  localparam int TCM_STUCK_BIT = 3;
  localparam logic [TCM_DATA_W-1:0] TCM_STUCK_MASK = TCM_DATA_W'(1) << TCM_STUCK_BIT;

  function automatic logic [TCM_DATA_W-1:0] tcm_stuck(input logic [TCM_DATA_W-1:0] data,
                                                      input logic [TCM_STRB_W-1:0] strobes);
    if (i_tb_tcm_partial && &strobes) return data;
    return i_tb_tcm_value ? data | TCM_STUCK_MASK : data & ~TCM_STUCK_MASK;
  endfunction

  always @(*) begin
    if (i_tb_tcm_force[0])
      force u_dut.u_tcm.issue_wdata = tcm_stuck(u_dut.u_tcm.issue_word, u_dut.u_tcm.issue_wstrb);
    else release u_dut.u_tcm.issue_wdata;
    if (i_tb_tcm_force[1])
      force u_dut.u_tcm.copy_wdata = tcm_stuck(u_dut.u_tcm.check_wdata[0],
                                               u_dut.u_tcm.check_wstrb[0]);
    else release u_dut.u_tcm.copy_wdata;
  end
`endif

  // --------------------------------------------------------------------------
  // Commit-buffer write address fault
  // --------------------------------------------------------------------------
  // ID bit 0 of one write address is inverted ahead of the branch to the
  // descriptor and its encoder, at the first single-beat allocation from
  // +tb_cbuf_aw_fault=<cycles> on. A single beat can be stored in the cycle
  // after its address, which gives the earliest possible B. The reaction
  // latency is printed, and the descriptor is watched until a discard drops
  // it.
  localparam int CBUF_DESC_W = $clog2(CBUF_BURSTS);

  logic                   cbuf_fault_on;
  logic                   cbuf_fault_live;
  logic                   cbuf_fault_done;
  int unsigned            cbuf_fault_after;
  int unsigned            cbuf_fault_cycles;
  int unsigned            cbuf_fault_at;
  logic                   cbuf_react_seen;
  logic                   cbuf_fault_watch;
  logic [CBUF_DESC_W-1:0] cbuf_fault_desc;

  initial cbuf_fault_on = $value$plusargs("tb_cbuf_aw_fault=%d", cbuf_fault_after);

  assign cbuf_fault_live = cbuf_fault_on && !cbuf_fault_done &&
      cbuf_fault_cycles >= cbuf_fault_after && u_dut.u_cbuf.u_write.i_aw.ax.len == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cbuf_fault_cycles <= 0;
      cbuf_fault_done   <= 1'b0;
      cbuf_react_seen   <= 1'b0;
      cbuf_fault_watch  <= 1'b0;
    end else begin
      cbuf_fault_cycles <= cbuf_fault_cycles + 1;
      if (cbuf_fault_live && u_dut.u_cbuf.u_write.alloc) begin
        cbuf_fault_done  <= 1'b1;
        cbuf_fault_at    <= cbuf_fault_cycles;
        cbuf_fault_watch <= 1'b1;
        cbuf_fault_desc  <= u_dut.u_cbuf.u_write.tail_r[CBUF_DESC_W-1:0];
      end else if (u_dut.u_rsq.o_discard) begin
        cbuf_fault_watch <= 1'b0;
      end
      if (cbuf_fault_done && !cbuf_react_seen && (u_dut.u_rsq.o_discard || o_tb_failstop != 2'b00))
      begin
        cbuf_react_seen <= 1'b1;
        if (u_dut.u_rsq.o_discard)
          $display("tb: commit-buffer AW fault at cycle %0d, discard %0d cycles later",
                   cbuf_fault_at, cbuf_fault_cycles - cbuf_fault_at);
        else
          $display("tb: commit-buffer AW fault at cycle %0d, fail-stop %0d cycles later",
                   cbuf_fault_at, cbuf_fault_cycles - cbuf_fault_at);
      end
    end
  end

`ifdef HWD_TB_STUCK_POINTS
  always @(*) begin
    if (cbuf_fault_live)
      force u_dut.u_cbuf.u_write.alloc_attr.id[0] = ~u_dut.u_cbuf.u_write.i_aw.ax.id[0];
    else release u_dut.u_cbuf.u_write.alloc_attr.id[0];
  end
`endif

  // --------------------------------------------------------------------------
  // Self-test stuck faults
  // --------------------------------------------------------------------------
  // Selected by plusargs and applied from the first self-test window after
  // +tb_stuck_after cycles, so that the ports are quiet when a closed
  // admission would otherwise hold a beat.
  localparam int SELECT_SOURCE = 5;
  localparam int INJECT_SOURCE = 9;

  logic        stuck_admit;
  logic        stuck_select;
  logic        stuck_inject;
  logic        stuck_copy;
  logic        stuck_on;
  int unsigned stuck_after;
  int unsigned stuck_cycles;

  initial begin
    stuck_admit  = $test$plusargs("tb_stuck_admit");
    stuck_select = $test$plusargs("tb_stuck_select");
    stuck_inject = $test$plusargs("tb_stuck_inject");
    stuck_copy   = $test$plusargs("tb_stuck_copy");
    if (!$value$plusargs("tb_stuck_after=%d", stuck_after)) stuck_after = 0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stuck_cycles <= 0;
      stuck_on     <= 1'b0;
    end else begin
      stuck_cycles <= stuck_cycles + 1;
      if (stuck_cycles >= stuck_after && u_dut.cmp_test_busy) stuck_on <= 1'b1;
    end
  end

`ifdef HWD_TB_STUCK_POINTS
  always @(*) begin
    if (stuck_on && stuck_admit) force u_dut.u_fence.o_admit[0] = 1'b0;
    else release u_dut.u_fence.o_admit[0];
    if (stuck_on && stuck_select) force u_dut.u_fcu.g_select[SELECT_SOURCE].g_react[0].select = 1'b1;
    else release u_dut.u_fcu.g_select[SELECT_SOURCE].g_react[0].select;
    if (stuck_on && stuck_inject) force u_dut.u_fcu.g_leaf[INJECT_SOURCE].inject = 1'b0;
    else release u_dut.u_fcu.g_leaf[INJECT_SOURCE].inject;
    // The select copy line follows the configuration and never flips
    if (stuck_on && stuck_copy)
      force u_dut.u_regs.select_r[SELECT_SOURCE] = u_dut.u_regs.cfg.react[SELECT_SOURCE];
    else release u_dut.u_regs.select_r[SELECT_SOURCE];
  end
`endif

  // --------------------------------------------------------------------------
  // Reference alarm pair stuck nodes
  // --------------------------------------------------------------------------
  // +tb_stuck_ref_rail=N holds one node of a reference alarm path at its
  // reset value from the same self-test window on: the heartbeat
  // synchronizer of WDT copy 0 (0), the heartbeat flop of CLKMON copy 1 in
  // the reference domain (1) or the REF_STOP copy 0 toggle synchronizer (2).
  // The coverage build refuses a force of a register written with
  // non-blocking assignments, so it leaves point 1 out.
  int ref_rail_point;

  initial begin
    if (!$value$plusargs("tb_stuck_ref_rail=%d", ref_rail_point)) ref_rail_point = -1;
  end

`ifdef HWD_TB_STUCK_POINTS
  always @(*) begin
    if (stuck_on && ref_rail_point == 0) force u_dut.u_wdt.u_alarm_sync.g_rail[0].beat_sync = 1'b0;
    else release u_dut.u_wdt.u_alarm_sync.g_rail[0].beat_sync;
`ifndef HWD_COVERAGE_BUILD
    if (stuck_on && ref_rail_point == 1) force u_dut.u_clkmon.g_rail[1].beat_r = 1'b1;
    else release u_dut.u_clkmon.g_rail[1].beat_r;
`endif
    if (stuck_on && ref_rail_point == 2) force u_dut.u_clkmon.g_ref_state[0].ref_toggle_sync = 1'b0;
    else release u_dut.u_clkmon.g_ref_state[0].ref_toggle_sync;
  end
`endif

  // --------------------------------------------------------------------------
  // Checkpoint path faults
  // --------------------------------------------------------------------------
  // Data bits set in the mask are held inverted at one point while the force
  // is on: core 0's save word behind the compare tap (0), core 1's copy of it
  // (1), or the restore stream where it fans out to both cores (2). Each net
  // is forced whole, because plain Verilator cannot order a partial force of
  // a net that an always_comb block reads. Only the low 64 bits of the
  // restore word are touched, which are the data bits.
  localparam int CKPT_POINTS = 3;

  logic          [CKPT_POINTS-1:0] ckpt_force_on = '0;
  logic          [           63:0] ckpt_mask = '0;
  hwd_pkg::core_out_t              ckpt_out_mask;
  hwd_pkg::core_out_t              ckpt_staged_view;
  hwd_pkg::core_out_t              ckpt_copy_view;

  always_comb begin
    ckpt_out_mask           = '0;
    ckpt_out_mask.save.data = ckpt_mask;
  end

  assign ckpt_staged_view = u_dut.u_chan.o_cmp_a[hwd_pkg::CMP_W-1:hwd_pkg::CORE_GIVEN_W];
  assign ckpt_copy_view   = u_dut.u_chan.o_cmp_b[hwd_pkg::CMP_W-1:hwd_pkg::CORE_GIVEN_W];

  // One block per point, so that the restore point, which the staged
  // vector depends on at skew 0, forms no loop with the capture points.
  always @(*) begin
    if (ckpt_force_on[0]) force u_dut.u_chan.staged_out = ckpt_staged_view ^ ckpt_out_mask;
    else release u_dut.u_chan.staged_out;
  end

  always @(*) begin
    if (ckpt_force_on[1]) force u_dut.u_chan.copy_out = ckpt_copy_view ^ ckpt_out_mask;
    else release u_dut.u_chan.copy_out;
  end

  always @(*) begin
    if (ckpt_force_on[2])
      force u_dut.u_chan.port_rest = {u_dut.u_chan.u_port.rest_valid, u_dut.u_chan.u_port.rest_data} ^
          {ckpt_mask, 1'b0};
    else release u_dut.u_chan.port_rest;
  end

`else
  `include "hwd_gls_probes.svh"
`endif

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
`ifndef GATE_LEVEL
  // The faulty descriptor never gets an OKAY B, and no B at all under
  // fail-stop
  a_cbuf_fault_no_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cbuf_fault_watch && u_dut.u_cbuf.u_write.b_load &&
        u_dut.u_cbuf.u_write.bptr_r[CBUF_DESC_W-1:0] == cbuf_fault_desc
        |-> u_dut.u_cbuf.u_write.b_bad && o_tb_failstop == 2'b00);
`endif

  // Fail-safe pins toggle in antiphase while both fence copies are open
  property p_failsafe_antiphase;
    @(posedge i_clk) disable iff (!i_rst_n) (o_tb_open == 2'b11) |-> (o_failsafe[0] != o_failsafe[1]);
  endproperty
  a_failsafe_antiphase :
  assert property (p_failsafe_antiphase);

  // Nothing new is presented on system port 0 after fail-stop
  property p_aw_fenced;
    @(posedge i_clk) disable iff (!i_rst_n) ($rose(
        o_s0_awvalid
    ) && o_tb_failstop != 2'b00) |-> 1'b0;
  endproperty
  a_aw_fenced :
  assert property (p_aw_fenced);

  // Block-driven valids held with a stable payload until ready
  property p_hold(logic valid, logic ready, logic [127:0] payload);
    @(posedge i_clk) disable iff (!i_rst_n) (valid && !ready) |=> (valid && $stable(
        payload
    ));
  endproperty

  a_s0_aw :
  assert property (p_hold(
      o_s0_awvalid,
      i_s0_awready,
      128'({
        o_s0_awid, o_s0_awaddr, o_s0_awlen, o_s0_awsize, o_s0_awburst, o_s0_awcache
      })
  ));
  a_s0_w :
  assert property (p_hold(o_s0_wvalid, i_s0_wready, 128'({o_s0_wdata, o_s0_wstrb, o_s0_wlast})));
  a_s0_ar :
  assert property (p_hold(
      o_s0_arvalid,
      i_s0_arready,
      128'({
        o_s0_arid, o_s0_araddr, o_s0_arlen, o_s0_arsize, o_s0_arburst, o_s0_arcache
      })
  ));
  a_s1_aw :
  assert property (p_hold(
      o_s1_awvalid,
      i_s1_awready,
      128'({
        o_s1_awid, o_s1_awaddr, o_s1_awlen, o_s1_awsize, o_s1_awburst, o_s1_awcache
      })
  ));
  a_s1_w :
  assert property (p_hold(o_s1_wvalid, i_s1_wready, 128'({o_s1_wdata, o_s1_wstrb, o_s1_wlast})));
  a_s1_ar :
  assert property (p_hold(
      o_s1_arvalid,
      i_s1_arready,
      128'({
        o_s1_arid, o_s1_araddr, o_s1_arlen, o_s1_arsize, o_s1_arburst, o_s1_arcache
      })
  ));
  // A reset of the core ends its transfers, so its responses may fall then
  property p_hold_core(logic valid, logic ready, logic [127:0] payload);
    @(posedge i_clk) disable iff (!i_rst_n) (valid && !ready && o_c0_rst_n) |=> !o_c0_rst_n ||
        (valid && $stable(
        payload
    ));
  endproperty

  a_c0_b :
  assert property (p_hold_core(o_c0_bvalid, i_c0_bready, 128'({o_c0_bid, o_c0_bresp})));
  a_c0_r :
  assert property (p_hold_core(
      o_c0_rvalid, i_c0_rready, 128'({o_c0_rid, o_c0_rdata, o_c0_rresp, o_c0_rlast})
  ));
  a_c0_rest :
  assert property (p_hold_core(
      o_c0_rest_valid, i_c0_rest_ready, 128'({o_c0_rest_data, o_c0_rest_last})
  ));

  // APB completes within four wait states
  property p_apb_ready;
    @(posedge i_clk) disable iff (!i_rst_n) (i_psel && !i_penable) |-> ##[1:5] o_pready;
  endproperty
  a_apb_ready :
  assert property (p_apb_ready);

`endif

  // --------------------------------------------------------------------------
  // TCM and checkpoint bit flips, register copy forces and upsets
  // --------------------------------------------------------------------------
  // Called from the C++ tests between clock edges. Each returns 1 when it was
  // applied, and 0 in a netlist run, which has no such nets.
  export "DPI-C" function tb_tcm_peek;
  export "DPI-C" function tb_tcm_flip;
  export "DPI-C" function tb_reg_force;
  export "DPI-C" function tb_ckpt_force;
  export "DPI-C" function tb_ckpt_flip;
  export "DPI-C" function tb_reg_flip;

`ifndef GATE_LEVEL
  localparam int TCM_MACRO_W = 39;

  typedef logic [TCM_MACRO_W-1:0] tcm_column_t;

`define HWD_TB_TCM_MACRO(bank, col) \
  u_dut.u_tcm.g_bank[bank].u_bank.u_ram.g_row[0].g_col[col].g_2048x39.u_macro

`define HWD_TB_TCM_PEEK(bank) \
  bank: begin \
    low  = longint'(`HWD_TB_TCM_MACRO(bank, 0).mem[row]); \
    high = longint'(`HWD_TB_TCM_MACRO(bank, 1).mem[row]); \
  end

`define HWD_TB_TCM_FLIP(bank) \
  bank: begin \
    `HWD_TB_TCM_MACRO(bank, 0).mem[row] ^= tcm_column_t'(low); \
    `HWD_TB_TCM_MACRO(bank, 1).mem[row] ^= tcm_column_t'(high); \
  end

  // Raw macro words of one bank row, column 0 in low and column 1 in high
  function automatic int tb_tcm_peek(input int bank, input int row, output longint low,
                                     output longint high);
    low  = 0;
    high = 0;
    if (row < 0 || row >= TCM_BANK_WORDS) return 0;
    case (bank)
      `HWD_TB_TCM_PEEK(0)
      `HWD_TB_TCM_PEEK(1)
      `HWD_TB_TCM_PEEK(2)
      `HWD_TB_TCM_PEEK(3)
      `HWD_TB_TCM_PEEK(4)
      `HWD_TB_TCM_PEEK(5)
      `HWD_TB_TCM_PEEK(6)
      `HWD_TB_TCM_PEEK(7)
      default: return 0;
    endcase
    return 1;
  endfunction

  // Inverts the bits set in low and high in the stored row
  function automatic int tb_tcm_flip(input int bank, input int row, input longint low,
                                     input longint high);
    if (row < 0 || row >= TCM_BANK_WORDS) return 0;
    case (bank)
      `HWD_TB_TCM_FLIP(0)
      `HWD_TB_TCM_FLIP(1)
      `HWD_TB_TCM_FLIP(2)
      `HWD_TB_TCM_FLIP(3)
      `HWD_TB_TCM_FLIP(4)
      `HWD_TB_TCM_FLIP(5)
      `HWD_TB_TCM_FLIP(6)
      `HWD_TB_TCM_FLIP(7)
      default: return 0;
    endcase
    return 1;
  endfunction

`undef HWD_TB_TCM_MACRO
`undef HWD_TB_TCM_PEEK
`undef HWD_TB_TCM_FLIP

  // Register copies
  // Fields are numbered in the order of safe_cfg_t (0 to 20), then 21 for the
  // fault unit's select and check copies and 22 for its injection copies.
  // Index counts the bits of the whole field, element by element for the
  // arrays. Copy 0 is the first copy, copy 1 the inverted one. Both hooks act
  // on the next state of the copy, which Verilator can force, and not on the
  // flops themselves, which it cannot.
  localparam int REG_FIELDS = hwd_regs_pkg::NUM_FIELDS;
  localparam int REG_FIELD_MAX_W = hwd_regs_pkg::NUM_REGIONS * hwd_regs_pkg::REGION_W;

  typedef logic [1:0][REG_FIELD_MAX_W-1:0] reg_mask_t;

  reg_mask_t        reg_flip_mask   [REG_FIELDS];
  logic      [ 1:0] reg_flip_parity [REG_FIELDS];
  int               reg_flip_id     [REG_FIELDS];
  int               reg_flip_done   [REG_FIELDS];
  reg_mask_t        reg_force_mask  [REG_FIELDS];

  initial begin
    for (int field = 0; field < REG_FIELDS; field++) begin
      reg_flip_mask[field]   = '0;
      reg_flip_parity[field] = '0;
      reg_flip_id[field]     = 0;
      reg_force_mask[field]  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    reg_flip_done <= reg_flip_id;
  end

  function automatic bit reg_bit_ok(input int copy, input int field, input int index);
    return copy >= 0 && copy < 2 && field >= 0 && field < REG_FIELDS && index >= -1 &&
        index < hwd_regs_pkg::FIELD_W[field];
  endfunction

  // int tb_reg_flip(int copy, int field, int index): inverts bit index of
  // the field in that copy once, at the next clock edge, as an upset would,
  // and index -1 inverts the copy's parity bit of the field. Returns 1 when
  // applied.
  function automatic int tb_reg_flip(input int copy, input int field, input int index);
    if (!reg_bit_ok(copy, field, index)) return 0;
    if (reg_flip_id[field] == reg_flip_done[field]) begin
      reg_flip_mask[field]   = '0;
      reg_flip_parity[field] = '0;
    end
    if (index < 0) reg_flip_parity[field][copy] = ~reg_flip_parity[field][copy];
    else reg_flip_mask[field][copy][index] = ~reg_flip_mask[field][copy][index];
    reg_flip_id[field] = reg_flip_id[field] + 1;
    return 1;
  endfunction

  // One data bit of one copy is held inverted while the force is on, like a
  // stuck flop. Returns 1 when applied.
  function automatic int tb_reg_force(input int copy, input int field, input int index,
                                      input int enable);
    if (!reg_bit_ok(copy, field, index) || index < 0) return 0;
    reg_force_mask[field][copy] = '0;
    if (enable != 0) reg_force_mask[field][copy][index] = 1'b1;
    return 1;
  endfunction

  // The flipped parity bit is taken from the parity the copy already holds,
  // so a flip in a cycle in which the field loads keeps the old parity.
  for (genvar field = 0; field < REG_FIELDS; field++) begin : g_reg_copy
    localparam int W = hwd_regs_pkg::FIELD_W[field];

    logic [1:0][W-1:0] mask;
    logic [1:0]        parity_mask;
    logic              flip_on;

    assign flip_on = reg_flip_id[field] != reg_flip_done[field];

    always_comb begin
      for (int copy = 0; copy < 2; copy++) begin
        mask[copy] = reg_force_mask[field][copy][W-1:0];
        if (flip_on) mask[copy] ^= reg_flip_mask[field][copy][W-1:0];
      end
      parity_mask = flip_on ? reg_flip_parity[field] : '0;
    end

    always @(*) begin
      if (mask != '0)
        force u_dut.u_regs.g_field[field].u_copies.copy_nxt =
            u_dut.u_regs.g_field[field].u_copies.loaded ^
            u_dut.u_regs.g_field[field].u_copies.i_flip_nxt ^ mask;
      else release u_dut.u_regs.g_field[field].u_copies.copy_nxt;
      if (parity_mask != '0)
        force u_dut.u_regs.g_field[field].u_copies.parity_nxt =
            u_dut.u_regs.g_field[field].u_copies.parity_r ^ parity_mask;
      else release u_dut.u_regs.g_field[field].u_copies.parity_nxt;
    end
  end

  // Sets the mask and the force of one checkpoint point
  function automatic int tb_ckpt_force(input int point, input longint mask, input int enable);
    if (point < 0 || point >= CKPT_POINTS) return 0;
    ckpt_mask = mask;
    ckpt_force_on[point] = enable != 0;
    return 1;
  endfunction

  // Checkpoint buffer macros, 32 bits each, check bits in the low byte of
  // column 2
  localparam int CKPT_MACRO_W = 32;

  typedef logic [CKPT_MACRO_W-1:0] ckpt_column_t;

`define HWD_TB_CKPT_MACRO(buffer, col) \
  u_dut.u_ckpt.g_buffer[buffer].u_ram.g_row[0].g_col[col].g_256x32.u_macro.mem

  // Inverts the data and check bits set in the masks in one word of the
  // active checkpoint buffer
  function automatic int tb_ckpt_flip(input int index, input longint data_mask,
                                      input int check_mask);
    ckpt_column_t column[3];
    if (index < 0 || index >= STATE_WORDS) return 0;
    column[0] = ckpt_column_t'(data_mask);
    column[1] = ckpt_column_t'(data_mask >> CKPT_MACRO_W);
    column[2] = ckpt_column_t'(check_mask & 'hff);
    if (!u_dut.u_ckpt.o_active) begin
      `HWD_TB_CKPT_MACRO(0, 0)[index] ^= column[0];
      `HWD_TB_CKPT_MACRO(0, 1)[index] ^= column[1];
      `HWD_TB_CKPT_MACRO(0, 2)[index] ^= column[2];
    end else begin
      `HWD_TB_CKPT_MACRO(1, 0)[index] ^= column[0];
      `HWD_TB_CKPT_MACRO(1, 1)[index] ^= column[1];
      `HWD_TB_CKPT_MACRO(1, 2)[index] ^= column[2];
    end
    return 1;
  endfunction

`undef HWD_TB_CKPT_MACRO

`else
  function automatic int tb_ckpt_force(input int point, input longint mask, input int enable);
    return 0;
  endfunction

  function automatic int tb_ckpt_flip(input int index, input longint data_mask,
                                      input int check_mask);
    return 0;
  endfunction

  function automatic int tb_tcm_peek(input int bank, input int row, output longint low,
                                     output longint high);
    low  = 0;
    high = 0;
    return 0;
  endfunction

  function automatic int tb_tcm_flip(input int bank, input int row, input longint low,
                                     input longint high);
    return 0;
  endfunction

  function automatic int tb_reg_force(input int copy, input int field, input int index,
                                      input int enable);
    return 0;
  endfunction

  function automatic int tb_reg_flip(input int copy, input int field, input int index);
    return 0;
  endfunction
`endif

  // --------------------------------------------------------------------------
  // TCM controller stuck bits
  // --------------------------------------------------------------------------
  // One bit of one point inside the TCM controller is held at a value while
  // the point is on, and only one point is on at a time. The decoder and
  // pending-write points apply in every bank, the pending-write point to its
  // data bits only, and the scrub points only while a bank merges a scrub or
  // repair read. Returns 1 when applied, and 0 in a netlist run.
  export "DPI-C" function tb_tcm_stick;

`ifndef GATE_LEVEL
  localparam int STICK_POINTS = 8;
  localparam int STICK_DATA_DECODER = 0;
  localparam int STICK_COPY_DECODER = 1;
  localparam int STICK_PENDING = 2;
  localparam int STICK_SCRUB_DATA = 3;
  localparam int STICK_SCRUB_COPY = 4;
  localparam int STICK_WRITE_ENABLE = 5;
  localparam int STICK_STROBE = 6;
  localparam int STICK_ADDRESS = 7;

  logic [STICK_POINTS-1:0] stick_on = '0;
  int                      stick_bit = 0;
  logic                    stick_value = 1'b0;

  function automatic int tb_tcm_stick(input int point, input int bit_index, input int value,
                                      input int enable);
    if (point < 0 || point >= STICK_POINTS || bit_index < 0 || bit_index >= ECC_CODE_W) return 0;
    stick_on = '0;
    stick_on[point] = enable != 0;
    stick_bit = bit_index;
    stick_value = value != 0;
    return 1;
  endfunction

  function automatic logic [ECC_CODE_W-1:0] stuck(input logic [ECC_CODE_W-1:0] word);
    logic [ECC_CODE_W-1:0] mask;
    mask = ECC_CODE_W'(1) << stick_bit;
    return stick_value ? word | mask : word & ~mask;
  endfunction

  // Each point has a block of its own, so that no block reads a net that its
  // own force drives. The coverage build cannot schedule such a loop.
  for (genvar bank = 0; bank < TCM_BANKS; bank++) begin : g_tcm_stick
    logic scrub;

    assign scrub = u_dut.u_tcm.g_bank[bank].u_bank.rmw_scrub_r;

    always @(*) begin
      if (stick_on[STICK_DATA_DECODER] || (stick_on[STICK_SCRUB_DATA] && scrub))
        force u_dut.u_tcm.g_bank[bank].u_bank.old_data =
            TCM_DATA_W'(stuck(ECC_CODE_W'(u_dut.u_tcm.g_bank[bank].u_bank.data_decoded)));
      else release u_dut.u_tcm.g_bank[bank].u_bank.old_data;
    end

    always @(*) begin
      if (stick_on[STICK_COPY_DECODER] || (stick_on[STICK_SCRUB_COPY] && scrub))
        force u_dut.u_tcm.g_bank[bank].u_bank.copy_old_data =
            TCM_DATA_W'(stuck(ECC_CODE_W'(u_dut.u_tcm.g_bank[bank].u_bank.copy_decoded)));
      else release u_dut.u_tcm.g_bank[bank].u_bank.copy_old_data;
    end

    always @(*) begin
      if (stick_on[STICK_PENDING])
        force u_dut.u_tcm.g_bank[bank].u_bank.pend_data =
            TCM_DATA_W'(stuck(ECC_CODE_W'(u_dut.u_tcm.g_bank[bank].u_bank.pend_data_r)));
      else release u_dut.u_tcm.g_bank[bank].u_bank.pend_data;
    end
  end

  always @(*) begin
    if (stick_on[STICK_WRITE_ENABLE]) force u_dut.u_tcm.lead_we = stick_value;
    else release u_dut.u_tcm.lead_we;
    if (stick_on[STICK_STROBE])
      force u_dut.u_tcm.lead_wstrb = TCM_STRB_W'(stuck(ECC_CODE_W'(u_dut.tcm_req[0].wstrb)));
    else release u_dut.u_tcm.lead_wstrb;
    if (stick_on[STICK_ADDRESS])
      force u_dut.u_tcm.lead_addr = TCM_ADDR_W'(stuck(ECC_CODE_W'(u_dut.tcm_req[0].addr)));
    else release u_dut.u_tcm.lead_addr;
  end
`else
  function automatic int tb_tcm_stick(input int point, input int bit_index, input int value,
                                      input int enable);
    return 0;
  endfunction
`endif

  // --------------------------------------------------------------------------
  // Undo log flips and TCM check-bit compare stuck at agree
  // --------------------------------------------------------------------------
  // The compare of one bank is held at agree from the same self-test window
  // as the stuck faults above. The window flag holds a random value until
  // the first reset, so the force waits for the reset to end. tb_undo_flip
  // inverts one bit of a stored undo log entry and returns 1 when applied.
  export "DPI-C" function tb_undo_flip;

`ifndef GATE_LEVEL
  localparam int CHECK_STUCK_BANK = 5;
  localparam int UNDO_MACRO_DEPTH = 256;
  localparam int UNDO_MACRO_W = 32;
  localparam int UNDO_ENTRY_W = 94;

  logic stuck_check_compare;

  initial stuck_check_compare = $test$plusargs("tb_stuck_tcm_compare");

  always @(*) begin
    if (i_rst_n && stuck_on && stuck_check_compare)
      force u_dut.u_tcm.g_bank[CHECK_STUCK_BANK].u_bank.u_check_cmp.o_differ = 1'b0;
    else release u_dut.u_tcm.g_bank[CHECK_STUCK_BANK].u_bank.u_check_cmp.o_differ;
  end

`define HWD_TB_UNDO_FLIP(row, col) \
  row * 3 + col: \
    u_dut.u_tcm.u_undo.u_log.g_row[row].g_col[col].g_256x32.u_macro.mem[entry][position % UNDO_MACRO_W] ^= 1'b1;

  function automatic int tb_undo_flip(input int index, input int position);
    int entry;
    if (index < 0 || index >= UNDO_ENTRIES || position < 0 || position >= UNDO_ENTRY_W) return 0;
    entry = index % UNDO_MACRO_DEPTH;
    case ((index / UNDO_MACRO_DEPTH) * 3 + position / UNDO_MACRO_W)
      `HWD_TB_UNDO_FLIP(0, 0)
      `HWD_TB_UNDO_FLIP(0, 1)
      `HWD_TB_UNDO_FLIP(0, 2)
      `HWD_TB_UNDO_FLIP(1, 0)
      `HWD_TB_UNDO_FLIP(1, 1)
      `HWD_TB_UNDO_FLIP(1, 2)
      default: return 0;
    endcase
    return 1;
  endfunction

`undef HWD_TB_UNDO_FLIP
`else
  function automatic int tb_undo_flip(input int index, input int position);
    return 0;
  endfunction
`endif

  // --------------------------------------------------------------------------
  // Core count
  // --------------------------------------------------------------------------
  export "DPI-C" function tb_core_count;

  function automatic int tb_core_count();
    return CORES;
  endfunction

  // --------------------------------------------------------------------------
  // Stuck-point build
  // --------------------------------------------------------------------------
  // A stuck point asked for on a build without the forces would leave the
  // design fault-free, so the run is stopped instead of passing.
`ifdef HWD_TB_STUCK_POINTS
`ifndef GATE_LEVEL
  localparam bit STUCK_POINTS = 1'b1;
`else
  localparam bit STUCK_POINTS = 1'b0;
`endif
`else
  localparam bit STUCK_POINTS = 1'b0;
`endif

  export "DPI-C" function tb_stuck_points;
  export "DPI-C" function tb_stuck_asked;

  function automatic int tb_stuck_points();
    return int'(STUCK_POINTS);
  endfunction

  // Plusargs that arm a point of the blocks above
  function automatic int tb_stuck_asked();
    return int'($test$plusargs("tb_stuck_admit") || $test$plusargs("tb_stuck_select") ||
                $test$plusargs("tb_stuck_inject") || $test$plusargs("tb_stuck_copy") ||
                $test$plusargs("tb_cbuf_aw_fault") || $test$plusargs("tb_stuck_ref_rail"));
  endfunction

  initial begin
    if (!STUCK_POINTS && tb_stuck_asked() != 0)
      $fatal(1, "tb: +tb_stuck_* and +tb_cbuf_aw_fault need the harness built with HWD_TB_STUCK_POINTS");
  end

  // --------------------------------------------------------------------------
  // Majority instance forces
  // --------------------------------------------------------------------------
  // One output bit of a majority instance is held inverted while the force is
  // on: TCM first (0), TCM second (1), system first (2), system second (3),
  // comparator copy 0 (4) and copy 1 (5). Copy 1 holds inverted vectors, so
  // its majority is the inverted majority.
  // The forced value is the instance's own majority of its inputs, computed
  // here, because a forced net cannot be read for its driven value.
  export "DPI-C" function tb_vote_force;

  localparam int VOTE_POINTS = 6;
  localparam int VOTE_W = hwd_pkg::CMP_W;
  // Taken from the parameter and not from $bits of a port inside the block.
  // A $bits of that port made the Verilator build size it with the unit's
  // default CORES and keep the 2-bit width in the 3-core instance.
  localparam int VOTE_CORES = CORES;

  logic [VOTE_POINTS-1:0] vote_force_on = '0;
  logic [     VOTE_W-1:0] vote_mask    [VOTE_POINTS];
  int                     vote_width   [VOTE_POINTS];

  initial begin
    for (int point = 0; point < VOTE_POINTS; point++) vote_mask[point] = '0;
  end

  function automatic logic [VOTE_W-1:0] vote(input logic [VOTE_W-1:0] a, input logic [VOTE_W-1:0] b,
                                             input logic [VOTE_W-1:0] c);
    return (a & b) | (a & c) | (b & c);
  endfunction

`ifndef GATE_LEVEL
  if (VOTE_CORES == 3) begin : g_vote_force
    localparam int TCM_REQ_W = $bits(tcm_req_t);

    core_out_t            port_model;
    logic [TCM_REQ_W-1:0] tcm_model;
    logic [   VOTE_W-1:0] sys_model;
    logic [   VOTE_W-1:0] copy0_model;
    logic [   VOTE_W-1:0] copy1_model;

    // The TCM first majority is forced whole, with the bit flipped in its
    // request field, because the coverage build does not apply a force to
    // one field of a packed structure.
    always_comb begin
      port_model = core_out_t'(vote(VOTE_W'(u_dut.core_out[0]), VOTE_W'(u_dut.core_out[1]),
                                    VOTE_W'(u_dut.core_out[2])));
      port_model.tcm = port_model.tcm ^ vote_mask[0][TCM_REQ_W-1:0];
    end

    assign tcm_model = TCM_REQ_W'(vote(VOTE_W'(u_dut.core_out[0].tcm), VOTE_W'(u_dut.core_out[1].tcm),
                                       VOTE_W'(u_dut.core_out[2].tcm)));
    assign sys_model = vote(u_dut.u_chan.o_cmp_a, u_dut.u_chan.o_cmp_b, u_dut.u_chan.o_cmp_c);
    assign copy0_model = vote(u_dut.u_cmp.copy0_a_r, u_dut.u_cmp.copy0_b_r,
                              u_dut.u_cmp.g_triple.copy0_c_r);
    assign copy1_model = vote(u_dut.u_cmp.copy1_a_n_r, u_dut.u_cmp.copy1_b_n_r,
                              u_dut.u_cmp.g_triple.copy1_c_n_r);

    initial begin
      vote_width[0] = TCM_REQ_W;
      vote_width[1] = TCM_REQ_W;
      vote_width[2] = VOTE_W;
      vote_width[3] = VOTE_W;
      vote_width[4] = VOTE_W;
      vote_width[5] = VOTE_W;
    end

    // One block per instance, as for the TCM points
    always @(*) begin
      if (vote_force_on[0]) force u_dut.u_chan.g_tcm_vote.port_vote = port_model;
      else release u_dut.u_chan.g_tcm_vote.port_vote;
    end

    always @(*) begin
      if (vote_force_on[1])
        force u_dut.u_chan.g_tcm_vote.tcm_second = tcm_model ^ vote_mask[1][TCM_REQ_W-1:0];
      else release u_dut.u_chan.g_tcm_vote.tcm_second;
    end

    always @(*) begin
      if (vote_force_on[2]) force u_dut.u_chan.g_sys_vote.sys_first = sys_model ^ vote_mask[2];
      else release u_dut.u_chan.g_sys_vote.sys_first;
    end

    always @(*) begin
      if (vote_force_on[3]) force u_dut.u_chan.g_sys_vote.sys_second = sys_model ^ vote_mask[3];
      else release u_dut.u_chan.g_sys_vote.sys_second;
    end

    always @(*) begin
      if (vote_force_on[4]) force u_dut.u_cmp.g_triple.copy0_major = copy0_model ^ vote_mask[4];
      else release u_dut.u_cmp.g_triple.copy0_major;
    end

    always @(*) begin
      if (vote_force_on[5]) force u_dut.u_cmp.g_triple.copy1_major_n = copy1_model ^ vote_mask[5];
      else release u_dut.u_cmp.g_triple.copy1_major_n;
    end
  end else begin : g_vote_none
    initial begin
      for (int point = 0; point < VOTE_POINTS; point++) vote_width[point] = 0;
    end
  end
`else
  initial begin
    for (int point = 0; point < VOTE_POINTS; point++) vote_width[point] = 0;
  end
`endif

  // Called as tb_vote_force(instance, bit, enable). Returns 0 for an instance
  // that this build does not have.
  function automatic int tb_vote_force(input int point, input int position, input int enable);
    if (point < 0 || point >= VOTE_POINTS) return 0;
    if (position < 0 || position >= vote_width[point]) return 0;
    vote_mask[point] = VOTE_W'(1) << position;
    vote_force_on[point] = enable != 0;
    return 1;
  endfunction


  // --------------------------------------------------------------------------
  // Checkpoint store control faults
  // --------------------------------------------------------------------------
  // Points of tb_ckpt_peek: capture count (0), capture index (1), restore
  // count (2), restore index (3), active select copies (4, 5), captured flag
  // copies (6, 7), word counts of buffers 0 and 1 in copy 0 (8, 9) and copy
  // 1 (10, 11), staged save word and its check copy (12, 13), and the check
  // bits formed from each (14, 15). Point 16 + n reads the next state of
  // point n (0 to 13). tb_ckpt_deposit writes one of points 0 to 13 once, as
  // an upset would, and tb_ckpt_hold holds one until released. Both act on
  // the register's next state, which Verilator can force, so a written value
  // reaches the register at the next clock edge. tb_ckpt_address holds
  // address bits of one buffer's RAM, and tb_ckpt_check holds one check-bit
  // generator of the save stage (0 the staged word's, 1 the check copy's) at
  // a value.
  export "DPI-C" function tb_ckpt_peek;
  export "DPI-C" function tb_ckpt_deposit;
  export "DPI-C" function tb_ckpt_hold;
  export "DPI-C" function tb_ckpt_address;
  export "DPI-C" function tb_ckpt_check;

`ifndef GATE_LEVEL
  localparam int CTL_POINTS = 14;
  localparam int COUNT_W = $bits(u_dut.u_ckpt.cap_count_r);
  localparam int INDEX_W = $bits(u_dut.u_ckpt.cap_index_r);
  localparam int ISSUE_W = $bits(u_dut.u_ckpt.issue_count_r);
  localparam int REST_INDEX_W = $bits(u_dut.u_ckpt.rest_index_r);
  localparam int WORDS_W = $bits(u_dut.u_ckpt.words_r[0]);
  localparam int WORD_COUNTS_W = $bits(u_dut.u_ckpt.words_r);
  localparam int STAGED_W = $bits(u_dut.u_chan.u_stage.s1_save_data_r);
  localparam int CKPT_ADDR_W = $clog2(STATE_WORDS);
  localparam int SAVE_CHECK_W = $bits(u_dut.u_chan.u_stage.save_own_check);

  logic [CTL_POINTS-1:0] ctl_hold_on = '0;
  logic [CTL_POINTS-1:0] ctl_force_on;
  logic [          63:0] ctl_value[CTL_POINTS];
  int                    ctl_write_id[CTL_POINTS];
  int                    ctl_write_done[CTL_POINTS];

  logic [           1:0] address_on = '0;
  logic [CKPT_ADDR_W-1:0] address_mask[2];
  logic [CKPT_ADDR_W-1:0] address_value[2];

  logic [           1:0] check_on = '0;
  logic [SAVE_CHECK_W-1:0] check_value[2];

  initial begin
    for (int point = 0; point < CTL_POINTS; point++) begin
      ctl_value[point]    = '0;
      ctl_write_id[point] = 0;
    end
    for (int k = 0; k < 2; k++) begin
      address_mask[k]  = '0;
      address_value[k] = '0;
      check_value[k]   = '0;
    end
  end

  // A write is forced until the clock edge after it was made
  always_ff @(posedge i_clk) begin
    ctl_write_done <= ctl_write_id;
  end

  always_comb begin
    for (int point = 0; point < CTL_POINTS; point++)
      ctl_force_on[point] = ctl_hold_on[point] || ctl_write_id[point] != ctl_write_done[point];
  end

  function automatic longint tb_ckpt_peek(input int point);
    case (point)
      0: return longint'(u_dut.u_ckpt.cap_count_r);
      1: return longint'(u_dut.u_ckpt.cap_index_r);
      2: return longint'(u_dut.u_ckpt.issue_count_r);
      3: return longint'(u_dut.u_ckpt.rest_index_r);
      4: return longint'(u_dut.u_ckpt.active_r);
      5: return longint'(u_dut.u_ckpt.active_copy_r);
      6: return longint'(u_dut.u_ckpt.captured_r);
      7: return longint'(u_dut.u_ckpt.captured_copy_r);
      8: return longint'(u_dut.u_ckpt.words_r[0]);
      9: return longint'(u_dut.u_ckpt.words_r[1]);
      10: return longint'(u_dut.u_ckpt.words_copy_r[0]);
      11: return longint'(u_dut.u_ckpt.words_copy_r[1]);
      12: return longint'(u_dut.u_chan.u_stage.s1_save_data_r);
      13: return longint'(u_dut.u_chan.u_stage.s1_save_copy_r);
      14: return longint'(u_dut.u_chan.u_stage.save_own_check);
      15: return longint'(u_dut.u_chan.u_stage.save_copy_check);
      16: return longint'(u_dut.u_ckpt.cap_count_nxt);
      17: return longint'(u_dut.u_ckpt.cap_index_nxt);
      18: return longint'(u_dut.u_ckpt.issue_count_nxt);
      19: return longint'(u_dut.u_ckpt.rest_index_nxt);
      20: return longint'(u_dut.u_ckpt.active_nxt);
      21: return longint'(u_dut.u_ckpt.active_copy_nxt);
      22: return longint'(u_dut.u_ckpt.captured_nxt);
      23: return longint'(u_dut.u_ckpt.captured_copy_nxt);
      24: return longint'(u_dut.u_ckpt.words_nxt[0]);
      25: return longint'(u_dut.u_ckpt.words_nxt[1]);
      26: return longint'(u_dut.u_ckpt.words_copy_nxt[0]);
      27: return longint'(u_dut.u_ckpt.words_copy_nxt[1]);
      28: return longint'(u_dut.u_chan.u_stage.s1_save_data_nxt);
      29: return longint'(u_dut.u_chan.u_stage.s1_save_copy_nxt);
      default: return -1;
    endcase
  endfunction

  // The word counts of one copy share a next-state net, which is forced
  // whole. The other buffer's count is taken from that net when the value
  // is set, so it must not change while the force is on.
  function automatic logic [63:0] ctl_net_value(input int point, input longint value);
    logic [1:0][WORDS_W-1:0] counts;
    case (point)
      8, 9: begin
        counts = u_dut.u_ckpt.words_nxt;
        counts[point-8] = WORDS_W'(value);
        return 64'(counts);
      end
      10, 11: begin
        counts = u_dut.u_ckpt.words_copy_nxt;
        counts[point-10] = WORDS_W'(value);
        return 64'(counts);
      end
      default: return value;
    endcase
  endfunction

  function automatic int tb_ckpt_deposit(input int point, input longint value);
    if (point < 0 || point >= CTL_POINTS) return 0;
    ctl_value[point]    = ctl_net_value(point, value);
    ctl_write_id[point] = ctl_write_id[point] + 1;
    return 1;
  endfunction

  function automatic int tb_ckpt_hold(input int point, input longint value, input int enable);
    if (point < 0 || point >= CTL_POINTS) return 0;
    if (enable != 0) ctl_value[point] = ctl_net_value(point, value);
    ctl_hold_on[point] = enable != 0;
    return 1;
  endfunction

  function automatic int tb_ckpt_address(input int buffer, input int mask, input int value,
                                         input int enable);
    if (buffer < 0 || buffer > 1) return 0;
    address_mask[buffer]  = CKPT_ADDR_W'(mask);
    address_value[buffer] = CKPT_ADDR_W'(value);
    address_on[buffer]    = enable != 0;
    return 1;
  endfunction

  function automatic int tb_ckpt_check(input int point, input int enable, input int value);
    if (point < 0 || point > 1) return 0;
    check_on[point]    = enable != 0;
    check_value[point] = SAVE_CHECK_W'(value);
    return 1;
  endfunction

  // Next-state forces
  // The two word-count points of a copy drive the same net, buffer 1 taking
  // precedence when both are on.
  always @(*) begin
    if (ctl_force_on[0]) force u_dut.u_ckpt.cap_count_nxt = COUNT_W'(ctl_value[0]);
    else release u_dut.u_ckpt.cap_count_nxt;
  end

  always @(*) begin
    if (ctl_force_on[1]) force u_dut.u_ckpt.cap_index_nxt = INDEX_W'(ctl_value[1]);
    else release u_dut.u_ckpt.cap_index_nxt;
  end

  always @(*) begin
    if (ctl_force_on[2]) force u_dut.u_ckpt.issue_count_nxt = ISSUE_W'(ctl_value[2]);
    else release u_dut.u_ckpt.issue_count_nxt;
  end

  always @(*) begin
    if (ctl_force_on[3]) force u_dut.u_ckpt.rest_index_nxt = REST_INDEX_W'(ctl_value[3]);
    else release u_dut.u_ckpt.rest_index_nxt;
  end

  always @(*) begin
    if (ctl_force_on[4]) force u_dut.u_ckpt.active_nxt = ctl_value[4][0];
    else release u_dut.u_ckpt.active_nxt;
  end

  always @(*) begin
    if (ctl_force_on[5]) force u_dut.u_ckpt.active_copy_nxt = ctl_value[5][0];
    else release u_dut.u_ckpt.active_copy_nxt;
  end

  always @(*) begin
    if (ctl_force_on[6]) force u_dut.u_ckpt.captured_nxt = ctl_value[6][0];
    else release u_dut.u_ckpt.captured_nxt;
  end

  always @(*) begin
    if (ctl_force_on[7]) force u_dut.u_ckpt.captured_copy_nxt = ctl_value[7][0];
    else release u_dut.u_ckpt.captured_copy_nxt;
  end

  always @(*) begin
    if (ctl_force_on[9]) force u_dut.u_ckpt.words_nxt = WORD_COUNTS_W'(ctl_value[9]);
    else if (ctl_force_on[8]) force u_dut.u_ckpt.words_nxt = WORD_COUNTS_W'(ctl_value[8]);
    else release u_dut.u_ckpt.words_nxt;
  end

  always @(*) begin
    if (ctl_force_on[11]) force u_dut.u_ckpt.words_copy_nxt = WORD_COUNTS_W'(ctl_value[11]);
    else if (ctl_force_on[10]) force u_dut.u_ckpt.words_copy_nxt = WORD_COUNTS_W'(ctl_value[10]);
    else release u_dut.u_ckpt.words_copy_nxt;
  end

  always @(*) begin
    if (ctl_force_on[12])
      force u_dut.u_chan.u_stage.s1_save_data_nxt = STAGED_W'(ctl_value[12]);
    else release u_dut.u_chan.u_stage.s1_save_data_nxt;
  end

  always @(*) begin
    if (ctl_force_on[13])
      force u_dut.u_chan.u_stage.s1_save_copy_nxt = STAGED_W'(ctl_value[13]);
    else release u_dut.u_chan.u_stage.s1_save_copy_nxt;
  end

  // The macros' address inputs are forced from the RAM's own input, which
  // keeps the driven address.
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_ckpt_address
    logic [CKPT_ADDR_W-1:0] stuck_address;

    assign stuck_address = (u_dut.u_ckpt.g_buffer[buffer].u_ram.i_addr & ~address_mask[buffer]) |
        (address_value[buffer] & address_mask[buffer]);

    for (genvar col = 0; col < 3; col++) begin : g_col
      always @(*) begin
        if (address_on[buffer])
          force u_dut.u_ckpt.g_buffer[buffer].u_ram.g_row[0].g_col[col].g_256x32.u_macro.addr_in =
              stuck_address;
        else release u_dut.u_ckpt.g_buffer[buffer].u_ram.g_row[0].g_col[col].g_256x32.u_macro.addr_in;
      end
    end
  end

  always @(*) begin
    if (check_on[0]) force u_dut.u_chan.u_stage.save_own_check = check_value[0];
    else release u_dut.u_chan.u_stage.save_own_check;
  end

  always @(*) begin
    if (check_on[1]) force u_dut.u_chan.u_stage.save_copy_check = check_value[1];
    else release u_dut.u_chan.u_stage.save_copy_check;
  end
`else
  function automatic longint tb_ckpt_peek(input int point);
    return -1;
  endfunction

  function automatic int tb_ckpt_deposit(input int point, input longint value);
    return 0;
  endfunction

  function automatic int tb_ckpt_hold(input int point, input longint value, input int enable);
    return 0;
  endfunction

  function automatic int tb_ckpt_address(input int buffer, input int mask, input int value,
                                         input int enable);
    return 0;
  endfunction

  function automatic int tb_ckpt_check(input int point, input int enable, input int value);
    return 0;
  endfunction
`endif

  // --------------------------------------------------------------------------
  // Masks, held cores and comparator registers of three cores
  // --------------------------------------------------------------------------
  export "DPI-C" function tb_core_mask;
  export "DPI-C" function tb_core_hold;
  export "DPI-C" function tb_cmp_stuck;

  // Cores set aside by the sequencer (bit N core N), and cores held in reset
  // beyond the common reset (retired)
`ifndef GATE_LEVEL
  function automatic int tb_core_mask();
    return int'(u_dut.u_chan.i_mask);
  endfunction

  function automatic int tb_core_hold();
    return int'(u_dut.u_chan.i_core_hold);
  endfunction
`else
  function automatic int tb_core_mask();
    return 0;
  endfunction

  function automatic int tb_core_hold();
    return 0;
  endfunction
`endif

  // The vector register of core N in comparator copy k is held equal to that
  // of core N + 1 (mod 3), so the tree of core N in that copy sees no
  // difference. Bit 3k + N of the enable word selects the register.
  logic [5:0] cmp_stuck_on = '0;
  logic [5:0] cmp_stuck_taken = '0;

`ifndef GATE_LEVEL
  if (VOTE_CORES == 3) begin : g_cmp_stuck
    logic [VOTE_W-1:0] shadow[6];
    logic [VOTE_W-1:0] next  [6];

    // Shadow registers
    // The coverage build refuses a release of a register that the design
    // writes with non-blocking assignments. A register that has been held
    // therefore stays forced, to its shadow copy once the hold ends. The
    // shadow loads the same input and reset value as the register, and reads
    // of the next core take the shadow, so that no force reads a forced net.
    assign next[0] = u_dut.u_cmp.in_a[0];
    assign next[1] = u_dut.u_cmp.in_b[0];
    assign next[2] = u_dut.u_cmp.g_triple.in_c[0];
    assign next[3] = ~u_dut.u_cmp.in_a[1];
    assign next[4] = ~u_dut.u_cmp.in_b[1];
    assign next[5] = ~u_dut.u_cmp.g_triple.in_c[1];

    for (genvar point = 0; point < 6; point++) begin : g_shadow
      always_ff @(posedge u_dut.u_cmp.i_clk) begin
        if (!u_dut.u_cmp.i_rst_n) shadow[point] <= point < 3 ? '0 : '1;
        else shadow[point] <= next[point];
      end
    end

    // Held registers
    always @(*) begin
      if (cmp_stuck_taken[0]) force u_dut.u_cmp.copy0_a_r = cmp_stuck_on[0] ? shadow[1] : shadow[0];
    end

    always @(*) begin
      if (cmp_stuck_taken[1]) force u_dut.u_cmp.copy0_b_r = cmp_stuck_on[1] ? shadow[2] : shadow[1];
    end

    always @(*) begin
      if (cmp_stuck_taken[2])
        force u_dut.u_cmp.g_triple.copy0_c_r = cmp_stuck_on[2] ? shadow[0] : shadow[2];
    end

    always @(*) begin
      if (cmp_stuck_taken[3]) force u_dut.u_cmp.copy1_a_n_r = cmp_stuck_on[3] ? shadow[4] : shadow[3];
    end

    always @(*) begin
      if (cmp_stuck_taken[4]) force u_dut.u_cmp.copy1_b_n_r = cmp_stuck_on[4] ? shadow[5] : shadow[4];
    end

    always @(*) begin
      if (cmp_stuck_taken[5])
        force u_dut.u_cmp.g_triple.copy1_c_n_r = cmp_stuck_on[5] ? shadow[3] : shadow[5];
    end
  end
`endif

  // Called as tb_cmp_stuck(copy, core, enable). Returns 0 where the build has
  // no third core.
  function automatic int tb_cmp_stuck(input int copy, input int core, input int enable);
    if (VOTE_CORES != 3 || copy < 0 || copy > 1 || core < 0 || core > 2) return 0;
    cmp_stuck_on[3*copy+core] = enable != 0;
    if (enable != 0) cmp_stuck_taken[3*copy+core] = 1'b1;
    return 1;
  endfunction

  // --------------------------------------------------------------------------
  // Channel points of three cores
  // --------------------------------------------------------------------------
  export "DPI-C" function tb_chan_force;

  // Point 1 or 2 holds the B ready of that port copy low, as the vote of the
  // three copies reads it. Point 3 holds the error output of core 1's TCM
  // decoder high.
  logic [3:1] chan_force_on = '0;

`ifndef GATE_LEVEL
  if (VOTE_CORES == 3) begin : g_chan_force
    always @(*) begin
      if (chan_force_on[1]) force u_dut.u_chan.u_port.g_copies.b_ready_copy[1] = 1'b0;
      else release u_dut.u_chan.u_port.g_copies.b_ready_copy[1];
      if (chan_force_on[2]) force u_dut.u_chan.u_port.g_copies.b_ready_copy[2] = 1'b0;
      else release u_dut.u_chan.u_port.g_copies.b_ready_copy[2];
      if (chan_force_on[3]) force u_dut.u_chan.g_tcm[1].u_tcm.o_err = 1'b1;
      else release u_dut.u_chan.g_tcm[1].u_tcm.o_err;
    end
  end
`endif

  // Called as tb_chan_force(point, enable). Returns 0 where the build has no
  // third core.
  function automatic int tb_chan_force(input int point, input int enable);
    if (VOTE_CORES != 3 || point < 1 || point > 3) return 0;
    chan_force_on[point] = enable != 0;
    return 1;
  endfunction

endmodule

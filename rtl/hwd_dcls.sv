// ============================================================================
// hwd_dcls.sv  Dual-core lockstep and rollback subsystem top
// ============================================================================

module hwd_dcls
  import hwd_pkg::*;
  import hwd_tr_tree_pkg::*;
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
    // The lock-mode request source is core 0 or core 1, so core 2's interrupt
    // and debug request inputs are read in neither build. The attribute waives
    // them alone in the slang lint.
    (* maybe_unused *)
    input  logic [      NUM_IRQ-1:0] i_c2_irq_in,
    output logic [      NUM_IRQ-1:0] o_c2_irq,
    // Not read, as the interrupt input above
    (* maybe_unused *)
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
    // Core 0 coprocessor port
    input  logic                     i_c0_cop_valid,
    output logic                     o_c0_cop_ready,
    input  logic [     COP_OP_W-1:0] i_c0_cop_op,
    input  logic [    COP_TAG_W-1:0] i_c0_cop_tag,
    input  logic [   COP_DATA_W-1:0] i_c0_cop_src_a,
    input  logic [   COP_DATA_W-1:0] i_c0_cop_src_b,
    output logic                     o_c0_cop_rvalid,
    input  logic                     i_c0_cop_rready,
    output logic [    COP_TAG_W-1:0] o_c0_cop_rtag,
    output logic [   COP_DATA_W-1:0] o_c0_cop_rdata,
    output logic                     o_c0_cop_rerr,
    // Core 1 coprocessor port
    input  logic                     i_c1_cop_valid,
    output logic                     o_c1_cop_ready,
    input  logic [     COP_OP_W-1:0] i_c1_cop_op,
    input  logic [    COP_TAG_W-1:0] i_c1_cop_tag,
    input  logic [   COP_DATA_W-1:0] i_c1_cop_src_a,
    input  logic [   COP_DATA_W-1:0] i_c1_cop_src_b,
    output logic                     o_c1_cop_rvalid,
    input  logic                     i_c1_cop_rready,
    output logic [    COP_TAG_W-1:0] o_c1_cop_rtag,
    output logic [   COP_DATA_W-1:0] o_c1_cop_rdata,
    output logic                     o_c1_cop_rerr,
    // Core 2 coprocessor port
    input  logic                     i_c2_cop_valid,
    output logic                     o_c2_cop_ready,
    input  logic [     COP_OP_W-1:0] i_c2_cop_op,
    input  logic [    COP_TAG_W-1:0] i_c2_cop_tag,
    input  logic [   COP_DATA_W-1:0] i_c2_cop_src_a,
    input  logic [   COP_DATA_W-1:0] i_c2_cop_src_b,
    output logic                     o_c2_cop_rvalid,
    input  logic                     i_c2_cop_rready,
    output logic [    COP_TAG_W-1:0] o_c2_cop_rtag,
    output logic [   COP_DATA_W-1:0] o_c2_cop_rdata,
    output logic                     o_c2_cop_rerr,
    // Coprocessor 0
    output logic                     o_cp0_rst_n,
    output logic                     o_cp0_valid,
    input  logic                     i_cp0_ready,
    output logic [     COP_OP_W-1:0] o_cp0_op,
    output logic [    COP_TAG_W-1:0] o_cp0_tag,
    output logic [   COP_DATA_W-1:0] o_cp0_src_a,
    output logic [   COP_DATA_W-1:0] o_cp0_src_b,
    input  logic                     i_cp0_rvalid,
    output logic                     o_cp0_rready,
    input  logic [    COP_TAG_W-1:0] i_cp0_rtag,
    input  logic [   COP_DATA_W-1:0] i_cp0_rdata,
    input  logic                     i_cp0_rerr,
    // Coprocessor 1
    output logic                     o_cp1_rst_n,
    output logic                     o_cp1_valid,
    input  logic                     i_cp1_ready,
    output logic [     COP_OP_W-1:0] o_cp1_op,
    output logic [    COP_TAG_W-1:0] o_cp1_tag,
    output logic [   COP_DATA_W-1:0] o_cp1_src_a,
    output logic [   COP_DATA_W-1:0] o_cp1_src_b,
    input  logic                     i_cp1_rvalid,
    output logic                     o_cp1_rready,
    input  logic [    COP_TAG_W-1:0] i_cp1_rtag,
    input  logic [   COP_DATA_W-1:0] i_cp1_rdata,
    input  logic                     i_cp1_rerr,
    // Coprocessor 2
    output logic                     o_cp2_rst_n,
    output logic                     o_cp2_valid,
    input  logic                     i_cp2_ready,
    output logic [     COP_OP_W-1:0] o_cp2_op,
    output logic [    COP_TAG_W-1:0] o_cp2_tag,
    output logic [   COP_DATA_W-1:0] o_cp2_src_a,
    output logic [   COP_DATA_W-1:0] o_cp2_src_b,
    input  logic                     i_cp2_rvalid,
    output logic                     o_cp2_rready,
    input  logic [    COP_TAG_W-1:0] i_cp2_rtag,
    input  logic [   COP_DATA_W-1:0] i_cp2_rdata,
    input  logic                     i_cp2_rerr,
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
    output logic [              1:0] o_failsafe
);

  if (CORES != 2 && CORES != 3) begin : g_cores_check
    $error("hwd_dcls: CORES must be 2 or 3");
  end

  // ==========================================================================
  // Core-side bundles
  // ==========================================================================

  core_out_t                              core_out                [          CORES];
  axi_rsp_t                               core_rsp                [          CORES];
  tcm_rsp_t                               core_tcm                [          CORES];
  logic       [              NUM_IRQ-1:0] soc_irq                 [      NUM_CORES];
  logic       [              NUM_IRQ-1:0] core_irq                [          CORES];
  logic                                   soc_dbg_req             [      NUM_CORES];
  logic                                   core_dbg_req            [          CORES];
  logic                                   core_irq_hold           [          CORES];
  logic                                   core_halt_req           [          CORES];
  logic                                   core_resume             [          CORES];
  logic                                   core_rst_n              [          CORES];
  logic                                   core_save_req           [          CORES];
  logic                                   core_save_ready         [          CORES];
  stream_t                                core_rest               [          CORES];
  cop_down_t                              core_cop                [          CORES];
  cop_up_t                                core_cop_given          [          CORES];
  cop_down_t                              cop_down                [          CORES];
  cop_up_t                                cop_up                  [          CORES];

  axi_req_t                               sys_req                 [      NUM_CORES];
  axi_rsp_t                               sys_rsp                 [      NUM_CORES];
  axi_req_t                               split_req               [      NUM_CORES];
  axi_rsp_t                               split_rsp               [      NUM_CORES];
  axi_req_t                               cbuf_sys_req;
  axi_rsp_t                               cbuf_sys_rsp;

  // ==========================================================================
  // Lockstep path
  // ==========================================================================

  logic       [                CMP_W-1:0] cmp_a;
  logic       [                CMP_W-1:0] cmp_b;
  logic       [                CMP_W-1:0] cmp_c;
  tcm_req_t                               tcm_copy;
  tr_t                                    cmp_alarm               [              2];
  logic       [                      2:0] cmp_minor               [              2];
  logic                                   cmp_test_busy;
  logic                                   cmp_test_abort;
  logic                                   cmp_test_done;
  logic                                   cmp_test_pass;
  logic                                   cmp_gate_test;
  logic                                   check_test;
  logic       [          ECC_CHECK_W-1:0] check_a;
  logic       [          ECC_CHECK_W-1:0] check_b;
  logic       [            TCM_BANKS-1:0] check_differ;
  logic                                   fence_open              [              2];
  logic                                   fence_admit             [              2];
  logic                                   fence_gate_probe        [              2];
  logic                                   fence_open_all;
  logic                                   chan_quiet;
  logic                                   chan_halted;
  logic                                   chan_idle;
  logic                                   split_idle;
  logic                                   chan_b_ready;
  logic                                   chan_r_ready;
  logic                                   chan_rest_ready;
  logic                                   ni_pending;

  logic                                   fwd_aw_valid;
  fwd_ax_t                                fwd_aw;
  logic                                   fwd_w_valid;
  fwd_w_t                                 fwd_w;
  logic                                   fwd_ar_valid;
  fwd_ax_t                                fwd_ar;
  logic                                   fwd_differ;
  logic                                   save_valid;
  fwd_save_t                              save_word;

  // ==========================================================================
  // Commit buffer, TCM and checkpoint
  // ==========================================================================

  logic                                   cbuf_aw_credit;
  logic                                   cbuf_w_credit;
  logic                                   cbuf_ar_credit;
  logic                                   cbuf_aw_hold;
  logic                                   cbuf_b_valid;
  axi_b_t                                 cbuf_b;
  logic                                   cbuf_r_valid;
  axi_r_t                                 cbuf_r;
  logic                                   cbuf_drained;
  logic                                   cbuf_hw_close;
  logic                                   cbuf_release_idle;
  logic                                   cbuf_empty;
  logic                                   cbuf_ni_busy;
  logic                                   cbuf_ni_wait;

  tcm_req_t                               tcm_req                 [      NUM_CORES];
  logic                                   tcm_ready               [      NUM_CORES];
  tcm_code_t                              tcm_code                [      NUM_CORES];
  logic                                   tcm_wr_block;
  logic                                   tcm_replay_done;
  logic                                   tcm_undo_hw;
  logic       [                      9:0] tcm_undo_count;

  logic                                   ckpt_cap_open;
  logic                                   ckpt_cap_done;
  logic                                   ckpt_cap_fail;
  logic                                   ckpt_stop;
  logic                                   ckpt_rest_stop;
  rest_code_t                             ckpt_rest;
  logic                                   ckpt_rest_done;
  logic                                   ckpt_active;
  logic       [          STATE_CNT_W-1:0] ckpt_words;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic                                   seq_halt_req;
  logic                                   seq_resume;
  logic                                   seq_core_rst_n;
  logic                                   seq_save_req;
  logic                                   seq_quiesce;
  logic                                   seq_irq_holdoff;
  logic                                   seq_flag_clear;
  logic                                   seq_ni_allow;
  logic                                   seq_test_start;
  logic                                   seq_test_active;
  logic                                   seq_reopen              [              2];
  logic                                   seq_cap_start;
  logic                                   seq_commit;
  logic                                   seq_abort;
  logic                                   seq_rest_start;
  logic                                   seq_discard;
  logic                                   seq_drain;
  logic                                   seq_replay;
  tr_t                                    seq_failstop_req;
  logic       [               SKEW_W-1:0] skew;
  logic                                   split;
  logic                                   half_swap;
  logic                                   save_src;
  logic       [                      2:0] fault_count;
  logic       [                     31:0] epoch_count;
  logic       [                     31:0] stall_cycles;
  logic       [                     31:0] close_count             [NUM_CLOSE_CAUSE];
  logic       [                     31:0] selftest_count;
  logic       [                      3:0] seq_state;
  logic       [            MAX_CORES-1:0] core_mask;
  logic       [            MAX_CORES-1:0] core_retired;
  logic       [                      2:0] fwd_count               [      MAX_CORES];
  logic       [                     31:0] resync_count;
  logic       [            MAX_CORES-1:0] core_mask_cmp           [              2];
  tr_t                                    src_minor               [      MAX_CORES];
  tr_t                                    src_retire              [      MAX_CORES];

  // ==========================================================================
  // Faults and configuration
  // ==========================================================================

  tr_t                                    src                     [        NUM_SRC];
  tr_t                                    src_cmp_alarm           [              2];
  tr_t                                    src_selftest;
  tr_t                                    src_fence;
  tr_t                                    src_rsq;
  tr_t                                    src_tcm_ce;
  tr_t                                    src_tcm_ue;
  tr_t                                    src_undo_ue;
  tr_t                                    src_ckpt_ce;
  tr_t                                    src_ckpt_ue;
  tr_t                                    src_buffer_ce;
  tr_t                                    src_buffer_ue;
  tr_t                                    src_rest_ce;
  tr_t                                    src_rest_ue;
  tr_t                                    src_ckpt_ctl;
  tr_t                                    src_ckpt_cap;
  tr_t                                    src_cbuf_ce;
  tr_t                                    src_cbuf_ue;
  tr_t                                    src_port_chk;
  tr_t                                    src_drain;
  tr_t                                    src_replay;
  tr_t                                    src_sys_werr;
  tr_t                                    src_reg;
  tr_t                                    src_reg_ce;
  tr_t                                    src_wdt;
  tr_t                                    src_clkmon;
  tr_t                                    src_ref_rst;
  tr_t                                    src_ref_stop;
  tr_t                                    src_tcm_rd;
  tr_t                                    src_tcm_req;
  logic       [        NUM_EXT_ALARM-1:0] alarm_t_sync;
  logic       [        NUM_EXT_ALARM-1:0] alarm_f_sync;
  tr_t                                    alarm_ext               [  NUM_EXT_ALARM];

  react_e                                 react                   [        NUM_SRC];
  logic       [              NUM_SRC-1:0] inject;
  logic       [              NUM_SRC-1:0] status_clear;
  logic       [              NUM_SRC-1:0] fcu_status;
  logic                                   fcu_first_valid;
  logic       [                SRC_W-1:0] fcu_first_src;
  logic                                   fcu_recover_req;
  logic       [             SELECT_W-1:0] select                  [        NUM_SRC];
  logic       [             SELECT_W-1:0] select_check            [        NUM_SRC];
  logic       [              NUM_SRC-1:0] gate_inject;
  logic       [              NUM_SRC-1:0] gate_check;
  logic                                   sweep;
  logic       [             SELECT_W-1:0] sweep_flip;
  logic                                   check_sweep;
  logic                                   check_spread;
  logic       [             SELECT_W-1:0] check_select;
  logic       [              NUM_SRC-1:0] check_inject;
  logic       [             SELECT_W-1:0] check_flip;
  logic       [              NUM_SRC-1:0] check_walk;
  logic       [              NUM_SRC-1:0] sweep_walk;
  logic                                   sweep_hold;
  logic                                   check_hold;
  tr_t                                    repair_hold;
  logic                                   sweep_spread;
  logic       [             SELECT_W-1:0] sweep_select;
  logic       [              NUM_SRC-1:0] sweep_inject;
  logic       [              NUM_SRC-1:0] stop_check;
  logic                                   cmp_test_failed;
  logic                                   cmp_fence_reopen        [              2];
  logic                                   cmp_fence_failstop      [              2];
  logic                                   cmp_fence_close;
  logic                                   cmp_fence_failstop_test;
  logic                                   fence_reopen            [              2];
  logic                                   fence_failstop          [              2];
  logic                                   fence_close;
  logic                                   failstop                [              2];
  logic                                   failstop_any;
  logic                                   failstop_next;
  logic       [                      1:0] cbuf_admit;

  logic       [               SKEW_W-1:0] skew_cfg;
  logic       [                     31:0] epoch_timer;
  logic       [                     15:0] selftest_period;
  logic       [                      2:0] fault_limit;
  logic       [                      7:0] clear_epochs;
  logic       [                      6:0] hw_bursts;
  logic       [                      9:0] hw_beats;
  logic       [                      9:0] undo_hw_mark;
  logic                                   scrub_en;
  logic                                   sw_close;
  logic                                   selftest_req;
  logic                                   split_req_cfg;
  logic                                   lock_src_cfg;
  logic       [AXI_ADDR_W-1:REGION_GRAIN] region_base             [    NUM_REGIONS];
  logic       [AXI_ADDR_W-1:REGION_GRAIN] region_limit            [    NUM_REGIONS];
  logic       [          NUM_REGIONS-1:0] region_en;
  logic       [                     31:0] recovery_count;
  logic                                   wdt_enable;
  logic       [                     23:0] wdt_min;
  logic       [                     23:0] wdt_max;
  logic                                   wdt_kick;
  logic                                   wdt_bad_kick;
  logic                                   clkmon_enable;
  logic       [                     15:0] clkmon_window;
  logic       [                     23:0] clkmon_low;
  logic       [                     23:0] clkmon_high;
  logic       [                     23:0] clkmon_count;
  logic                                   ref_in_reset;
  logic                                   ref_known;
  logic                                   ref_quiet;

  // ==========================================================================
  // Reset stage
  // ==========================================================================
  // i_rst_n reaches only this register, the APB response registers and the
  // port gates. Every other core-domain register is reset by the registered
  // copy, so the reset input does not sit at the root of a tree that also
  // feeds the outputs.
  logic                                   block_rst_n_r;
  logic                                   port_rst_n;
  logic                                   apb_ready;
  logic                                   apb_slverr;

  always_ff @(posedge i_clk) begin
    block_rst_n_r <= i_rst_n;
  end

  // The ports stay closed for one cycle after i_rst_n rises, while the logic
  // behind them still takes the reset from the registered copy.
  assign port_rst_n = i_rst_n & block_rst_n_r;

  // ==========================================================================
  // Port packing
  // ==========================================================================

  hwd_ports #(
      .CORES(CORES)
  ) u_ports (
      .i_port_rst_n     (port_rst_n),
      .i_c0_awvalid     (i_c0_awvalid),
      .o_c0_awready     (o_c0_awready),
      .i_c0_awid        (i_c0_awid),
      .i_c0_awaddr      (i_c0_awaddr),
      .i_c0_awlen       (i_c0_awlen),
      .i_c0_awsize      (i_c0_awsize),
      .i_c0_awburst     (i_c0_awburst),
      .i_c0_awlock      (i_c0_awlock),
      .i_c0_awcache     (i_c0_awcache),
      .i_c0_awprot      (i_c0_awprot),
      .i_c0_awqos       (i_c0_awqos),
      .i_c0_wvalid      (i_c0_wvalid),
      .o_c0_wready      (o_c0_wready),
      .i_c0_wdata       (i_c0_wdata),
      .i_c0_wstrb       (i_c0_wstrb),
      .i_c0_wlast       (i_c0_wlast),
      .o_c0_bvalid      (o_c0_bvalid),
      .i_c0_bready      (i_c0_bready),
      .o_c0_bid         (o_c0_bid),
      .o_c0_bresp       (o_c0_bresp),
      .i_c0_arvalid     (i_c0_arvalid),
      .o_c0_arready     (o_c0_arready),
      .i_c0_arid        (i_c0_arid),
      .i_c0_araddr      (i_c0_araddr),
      .i_c0_arlen       (i_c0_arlen),
      .i_c0_arsize      (i_c0_arsize),
      .i_c0_arburst     (i_c0_arburst),
      .i_c0_arlock      (i_c0_arlock),
      .i_c0_arcache     (i_c0_arcache),
      .i_c0_arprot      (i_c0_arprot),
      .i_c0_arqos       (i_c0_arqos),
      .o_c0_rvalid      (o_c0_rvalid),
      .i_c0_rready      (i_c0_rready),
      .o_c0_rid         (o_c0_rid),
      .o_c0_rdata       (o_c0_rdata),
      .o_c0_rresp       (o_c0_rresp),
      .o_c0_rlast       (o_c0_rlast),
      .i_c0_tcm_req     (i_c0_tcm_req),
      .i_c0_tcm_we      (i_c0_tcm_we),
      .i_c0_tcm_addr    (i_c0_tcm_addr),
      .i_c0_tcm_wdata   (i_c0_tcm_wdata),
      .i_c0_tcm_wstrb   (i_c0_tcm_wstrb),
      .o_c0_tcm_ready   (o_c0_tcm_ready),
      .o_c0_tcm_rdata   (o_c0_tcm_rdata),
      .o_c0_tcm_err     (o_c0_tcm_err),
      .i_c0_irq_in      (i_c0_irq_in),
      .o_c0_irq         (o_c0_irq),
      .i_c0_dbg_req_in  (i_c0_dbg_req_in),
      .o_c0_dbg_req     (o_c0_dbg_req),
      .o_c0_irq_hold    (o_c0_irq_hold),
      .o_c0_halt_req    (o_c0_halt_req),
      .i_c0_halted      (i_c0_halted),
      .o_c0_resume      (o_c0_resume),
      .o_c0_rst_n       (o_c0_rst_n),
      .o_c0_save_req    (o_c0_save_req),
      .i_c0_save_valid  (i_c0_save_valid),
      .o_c0_save_ready  (o_c0_save_ready),
      .i_c0_save_data   (i_c0_save_data),
      .i_c0_save_last   (i_c0_save_last),
      .o_c0_rest_valid  (o_c0_rest_valid),
      .i_c0_rest_ready  (i_c0_rest_ready),
      .o_c0_rest_data   (o_c0_rest_data),
      .o_c0_rest_last   (o_c0_rest_last),
      .i_c1_awvalid     (i_c1_awvalid),
      .o_c1_awready     (o_c1_awready),
      .i_c1_awid        (i_c1_awid),
      .i_c1_awaddr      (i_c1_awaddr),
      .i_c1_awlen       (i_c1_awlen),
      .i_c1_awsize      (i_c1_awsize),
      .i_c1_awburst     (i_c1_awburst),
      .i_c1_awlock      (i_c1_awlock),
      .i_c1_awcache     (i_c1_awcache),
      .i_c1_awprot      (i_c1_awprot),
      .i_c1_awqos       (i_c1_awqos),
      .i_c1_wvalid      (i_c1_wvalid),
      .o_c1_wready      (o_c1_wready),
      .i_c1_wdata       (i_c1_wdata),
      .i_c1_wstrb       (i_c1_wstrb),
      .i_c1_wlast       (i_c1_wlast),
      .o_c1_bvalid      (o_c1_bvalid),
      .i_c1_bready      (i_c1_bready),
      .o_c1_bid         (o_c1_bid),
      .o_c1_bresp       (o_c1_bresp),
      .i_c1_arvalid     (i_c1_arvalid),
      .o_c1_arready     (o_c1_arready),
      .i_c1_arid        (i_c1_arid),
      .i_c1_araddr      (i_c1_araddr),
      .i_c1_arlen       (i_c1_arlen),
      .i_c1_arsize      (i_c1_arsize),
      .i_c1_arburst     (i_c1_arburst),
      .i_c1_arlock      (i_c1_arlock),
      .i_c1_arcache     (i_c1_arcache),
      .i_c1_arprot      (i_c1_arprot),
      .i_c1_arqos       (i_c1_arqos),
      .o_c1_rvalid      (o_c1_rvalid),
      .i_c1_rready      (i_c1_rready),
      .o_c1_rid         (o_c1_rid),
      .o_c1_rdata       (o_c1_rdata),
      .o_c1_rresp       (o_c1_rresp),
      .o_c1_rlast       (o_c1_rlast),
      .i_c1_tcm_req     (i_c1_tcm_req),
      .i_c1_tcm_we      (i_c1_tcm_we),
      .i_c1_tcm_addr    (i_c1_tcm_addr),
      .i_c1_tcm_wdata   (i_c1_tcm_wdata),
      .i_c1_tcm_wstrb   (i_c1_tcm_wstrb),
      .o_c1_tcm_ready   (o_c1_tcm_ready),
      .o_c1_tcm_rdata   (o_c1_tcm_rdata),
      .o_c1_tcm_err     (o_c1_tcm_err),
      .i_c1_irq_in      (i_c1_irq_in),
      .o_c1_irq         (o_c1_irq),
      .i_c1_dbg_req_in  (i_c1_dbg_req_in),
      .o_c1_dbg_req     (o_c1_dbg_req),
      .o_c1_irq_hold    (o_c1_irq_hold),
      .o_c1_halt_req    (o_c1_halt_req),
      .i_c1_halted      (i_c1_halted),
      .o_c1_resume      (o_c1_resume),
      .o_c1_rst_n       (o_c1_rst_n),
      .o_c1_save_req    (o_c1_save_req),
      .i_c1_save_valid  (i_c1_save_valid),
      .o_c1_save_ready  (o_c1_save_ready),
      .i_c1_save_data   (i_c1_save_data),
      .i_c1_save_last   (i_c1_save_last),
      .o_c1_rest_valid  (o_c1_rest_valid),
      .i_c1_rest_ready  (i_c1_rest_ready),
      .o_c1_rest_data   (o_c1_rest_data),
      .o_c1_rest_last   (o_c1_rest_last),
      .i_c2_awvalid     (i_c2_awvalid),
      .o_c2_awready     (o_c2_awready),
      .i_c2_awid        (i_c2_awid),
      .i_c2_awaddr      (i_c2_awaddr),
      .i_c2_awlen       (i_c2_awlen),
      .i_c2_awsize      (i_c2_awsize),
      .i_c2_awburst     (i_c2_awburst),
      .i_c2_awlock      (i_c2_awlock),
      .i_c2_awcache     (i_c2_awcache),
      .i_c2_awprot      (i_c2_awprot),
      .i_c2_awqos       (i_c2_awqos),
      .i_c2_wvalid      (i_c2_wvalid),
      .o_c2_wready      (o_c2_wready),
      .i_c2_wdata       (i_c2_wdata),
      .i_c2_wstrb       (i_c2_wstrb),
      .i_c2_wlast       (i_c2_wlast),
      .o_c2_bvalid      (o_c2_bvalid),
      .i_c2_bready      (i_c2_bready),
      .o_c2_bid         (o_c2_bid),
      .o_c2_bresp       (o_c2_bresp),
      .i_c2_arvalid     (i_c2_arvalid),
      .o_c2_arready     (o_c2_arready),
      .i_c2_arid        (i_c2_arid),
      .i_c2_araddr      (i_c2_araddr),
      .i_c2_arlen       (i_c2_arlen),
      .i_c2_arsize      (i_c2_arsize),
      .i_c2_arburst     (i_c2_arburst),
      .i_c2_arlock      (i_c2_arlock),
      .i_c2_arcache     (i_c2_arcache),
      .i_c2_arprot      (i_c2_arprot),
      .i_c2_arqos       (i_c2_arqos),
      .o_c2_rvalid      (o_c2_rvalid),
      .i_c2_rready      (i_c2_rready),
      .o_c2_rid         (o_c2_rid),
      .o_c2_rdata       (o_c2_rdata),
      .o_c2_rresp       (o_c2_rresp),
      .o_c2_rlast       (o_c2_rlast),
      .i_c2_tcm_req     (i_c2_tcm_req),
      .i_c2_tcm_we      (i_c2_tcm_we),
      .i_c2_tcm_addr    (i_c2_tcm_addr),
      .i_c2_tcm_wdata   (i_c2_tcm_wdata),
      .i_c2_tcm_wstrb   (i_c2_tcm_wstrb),
      .o_c2_tcm_ready   (o_c2_tcm_ready),
      .o_c2_tcm_rdata   (o_c2_tcm_rdata),
      .o_c2_tcm_err     (o_c2_tcm_err),
      .o_c2_irq         (o_c2_irq),
      .o_c2_dbg_req     (o_c2_dbg_req),
      .o_c2_irq_hold    (o_c2_irq_hold),
      .o_c2_halt_req    (o_c2_halt_req),
      .i_c2_halted      (i_c2_halted),
      .o_c2_resume      (o_c2_resume),
      .o_c2_rst_n       (o_c2_rst_n),
      .o_c2_save_req    (o_c2_save_req),
      .i_c2_save_valid  (i_c2_save_valid),
      .o_c2_save_ready  (o_c2_save_ready),
      .i_c2_save_data   (i_c2_save_data),
      .i_c2_save_last   (i_c2_save_last),
      .o_c2_rest_valid  (o_c2_rest_valid),
      .i_c2_rest_ready  (i_c2_rest_ready),
      .o_c2_rest_data   (o_c2_rest_data),
      .o_c2_rest_last   (o_c2_rest_last),
      .o_s0_awvalid     (o_s0_awvalid),
      .i_s0_awready     (i_s0_awready),
      .o_s0_awid        (o_s0_awid),
      .o_s0_awaddr      (o_s0_awaddr),
      .o_s0_awlen       (o_s0_awlen),
      .o_s0_awsize      (o_s0_awsize),
      .o_s0_awburst     (o_s0_awburst),
      .o_s0_awlock      (o_s0_awlock),
      .o_s0_awcache     (o_s0_awcache),
      .o_s0_awprot      (o_s0_awprot),
      .o_s0_awqos       (o_s0_awqos),
      .o_s0_wvalid      (o_s0_wvalid),
      .i_s0_wready      (i_s0_wready),
      .o_s0_wdata       (o_s0_wdata),
      .o_s0_wstrb       (o_s0_wstrb),
      .o_s0_wlast       (o_s0_wlast),
      .i_s0_bvalid      (i_s0_bvalid),
      .o_s0_bready      (o_s0_bready),
      .i_s0_bid         (i_s0_bid),
      .i_s0_bresp       (i_s0_bresp),
      .o_s0_arvalid     (o_s0_arvalid),
      .i_s0_arready     (i_s0_arready),
      .o_s0_arid        (o_s0_arid),
      .o_s0_araddr      (o_s0_araddr),
      .o_s0_arlen       (o_s0_arlen),
      .o_s0_arsize      (o_s0_arsize),
      .o_s0_arburst     (o_s0_arburst),
      .o_s0_arlock      (o_s0_arlock),
      .o_s0_arcache     (o_s0_arcache),
      .o_s0_arprot      (o_s0_arprot),
      .o_s0_arqos       (o_s0_arqos),
      .i_s0_rvalid      (i_s0_rvalid),
      .o_s0_rready      (o_s0_rready),
      .i_s0_rid         (i_s0_rid),
      .i_s0_rdata       (i_s0_rdata),
      .i_s0_rresp       (i_s0_rresp),
      .i_s0_rlast       (i_s0_rlast),
      .o_s1_awvalid     (o_s1_awvalid),
      .i_s1_awready     (i_s1_awready),
      .o_s1_awid        (o_s1_awid),
      .o_s1_awaddr      (o_s1_awaddr),
      .o_s1_awlen       (o_s1_awlen),
      .o_s1_awsize      (o_s1_awsize),
      .o_s1_awburst     (o_s1_awburst),
      .o_s1_awlock      (o_s1_awlock),
      .o_s1_awcache     (o_s1_awcache),
      .o_s1_awprot      (o_s1_awprot),
      .o_s1_awqos       (o_s1_awqos),
      .o_s1_wvalid      (o_s1_wvalid),
      .i_s1_wready      (i_s1_wready),
      .o_s1_wdata       (o_s1_wdata),
      .o_s1_wstrb       (o_s1_wstrb),
      .o_s1_wlast       (o_s1_wlast),
      .i_s1_bvalid      (i_s1_bvalid),
      .o_s1_bready      (o_s1_bready),
      .i_s1_bid         (i_s1_bid),
      .i_s1_bresp       (i_s1_bresp),
      .o_s1_arvalid     (o_s1_arvalid),
      .i_s1_arready     (i_s1_arready),
      .o_s1_arid        (o_s1_arid),
      .o_s1_araddr      (o_s1_araddr),
      .o_s1_arlen       (o_s1_arlen),
      .o_s1_arsize      (o_s1_arsize),
      .o_s1_arburst     (o_s1_arburst),
      .o_s1_arlock      (o_s1_arlock),
      .o_s1_arcache     (o_s1_arcache),
      .o_s1_arprot      (o_s1_arprot),
      .o_s1_arqos       (o_s1_arqos),
      .i_s1_rvalid      (i_s1_rvalid),
      .o_s1_rready      (o_s1_rready),
      .i_s1_rid         (i_s1_rid),
      .i_s1_rdata       (i_s1_rdata),
      .i_s1_rresp       (i_s1_rresp),
      .i_s1_rlast       (i_s1_rlast),
      .i_apb_ready      (apb_ready),
      .i_apb_slverr     (apb_slverr),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_core_out       (core_out),
      .i_core_cop       (core_cop),
      .o_soc_irq        (soc_irq),
      .o_soc_dbg_req    (soc_dbg_req),
      .i_core_rsp       (core_rsp),
      .i_core_tcm       (core_tcm),
      .i_core_irq       (core_irq),
      .i_core_dbg_req   (core_dbg_req),
      .i_core_irq_hold  (core_irq_hold),
      .i_core_halt_req  (core_halt_req),
      .i_core_resume    (core_resume),
      .i_core_rst_n     (core_rst_n),
      .i_core_save_req  (core_save_req),
      .i_core_save_ready(core_save_ready),
      .i_core_rest      (core_rest),
      .i_sys_req        (sys_req),
      .o_sys_rsp        (sys_rsp)
  );

  hwd_cop_ports #(
      .CORES(CORES)
  ) u_cop_ports (
      .i_port_rst_n   (port_rst_n),
      .i_c0_cop_valid (i_c0_cop_valid),
      .o_c0_cop_ready (o_c0_cop_ready),
      .i_c0_cop_op    (i_c0_cop_op),
      .i_c0_cop_tag   (i_c0_cop_tag),
      .i_c0_cop_src_a (i_c0_cop_src_a),
      .i_c0_cop_src_b (i_c0_cop_src_b),
      .o_c0_cop_rvalid(o_c0_cop_rvalid),
      .i_c0_cop_rready(i_c0_cop_rready),
      .o_c0_cop_rtag  (o_c0_cop_rtag),
      .o_c0_cop_rdata (o_c0_cop_rdata),
      .o_c0_cop_rerr  (o_c0_cop_rerr),
      .i_c1_cop_valid (i_c1_cop_valid),
      .o_c1_cop_ready (o_c1_cop_ready),
      .i_c1_cop_op    (i_c1_cop_op),
      .i_c1_cop_tag   (i_c1_cop_tag),
      .i_c1_cop_src_a (i_c1_cop_src_a),
      .i_c1_cop_src_b (i_c1_cop_src_b),
      .o_c1_cop_rvalid(o_c1_cop_rvalid),
      .i_c1_cop_rready(i_c1_cop_rready),
      .o_c1_cop_rtag  (o_c1_cop_rtag),
      .o_c1_cop_rdata (o_c1_cop_rdata),
      .o_c1_cop_rerr  (o_c1_cop_rerr),
      .i_c2_cop_valid (i_c2_cop_valid),
      .o_c2_cop_ready (o_c2_cop_ready),
      .i_c2_cop_op    (i_c2_cop_op),
      .i_c2_cop_tag   (i_c2_cop_tag),
      .i_c2_cop_src_a (i_c2_cop_src_a),
      .i_c2_cop_src_b (i_c2_cop_src_b),
      .o_c2_cop_rvalid(o_c2_cop_rvalid),
      .i_c2_cop_rready(i_c2_cop_rready),
      .o_c2_cop_rtag  (o_c2_cop_rtag),
      .o_c2_cop_rdata (o_c2_cop_rdata),
      .o_c2_cop_rerr  (o_c2_cop_rerr),
      .o_cp0_rst_n    (o_cp0_rst_n),
      .o_cp0_valid    (o_cp0_valid),
      .i_cp0_ready    (i_cp0_ready),
      .o_cp0_op       (o_cp0_op),
      .o_cp0_tag      (o_cp0_tag),
      .o_cp0_src_a    (o_cp0_src_a),
      .o_cp0_src_b    (o_cp0_src_b),
      .i_cp0_rvalid   (i_cp0_rvalid),
      .o_cp0_rready   (o_cp0_rready),
      .i_cp0_rtag     (i_cp0_rtag),
      .i_cp0_rdata    (i_cp0_rdata),
      .i_cp0_rerr     (i_cp0_rerr),
      .o_cp1_rst_n    (o_cp1_rst_n),
      .o_cp1_valid    (o_cp1_valid),
      .i_cp1_ready    (i_cp1_ready),
      .o_cp1_op       (o_cp1_op),
      .o_cp1_tag      (o_cp1_tag),
      .o_cp1_src_a    (o_cp1_src_a),
      .o_cp1_src_b    (o_cp1_src_b),
      .i_cp1_rvalid   (i_cp1_rvalid),
      .o_cp1_rready   (o_cp1_rready),
      .i_cp1_rtag     (i_cp1_rtag),
      .i_cp1_rdata    (i_cp1_rdata),
      .i_cp1_rerr     (i_cp1_rerr),
      .o_cp2_rst_n    (o_cp2_rst_n),
      .o_cp2_valid    (o_cp2_valid),
      .i_cp2_ready    (i_cp2_ready),
      .o_cp2_op       (o_cp2_op),
      .o_cp2_tag      (o_cp2_tag),
      .o_cp2_src_a    (o_cp2_src_a),
      .o_cp2_src_b    (o_cp2_src_b),
      .i_cp2_rvalid   (i_cp2_rvalid),
      .o_cp2_rready   (o_cp2_rready),
      .i_cp2_rtag     (i_cp2_rtag),
      .i_cp2_rdata    (i_cp2_rdata),
      .i_cp2_rerr     (i_cp2_rerr),
      .o_core_cop     (core_cop),
      .i_core_cop     (core_cop_given),
      .i_core_rst_n   (core_rst_n),
      .i_cop          (cop_down),
      .o_cop          (cop_up)
  );

  // ==========================================================================
  // Channel port unit
  // ==========================================================================

  hwd_chan #(
      .CORES(CORES)
  ) u_chan (
      .i_clk            (i_clk),
      .i_rst_n          (block_rst_n_r),
      .i_core_out       (core_out),
      .i_soc_irq        (soc_irq),
      .i_soc_dbg_req    (soc_dbg_req),
      .o_core_rsp       (core_rsp),
      .o_core_tcm       (core_tcm),
      .o_core_irq       (core_irq),
      .o_core_dbg_req   (core_dbg_req),
      .o_core_irq_hold  (core_irq_hold),
      .o_core_halt_req  (core_halt_req),
      .o_core_resume    (core_resume),
      .o_core_rst_n     (core_rst_n),
      .o_core_save_req  (core_save_req),
      .o_core_save_ready(core_save_ready),
      .o_core_rest      (core_rest),
      .o_core_cop       (core_cop_given),
      .o_cop            (cop_down),
      .i_cop            (cop_up),
      .i_split          (split),
      .i_skew           (skew),
      .i_halt_req       (seq_halt_req),
      .i_resume         (seq_resume),
      .i_core_rst_n     (seq_core_rst_n),
      .i_save_req       (seq_save_req),
      .i_irq_holdoff    (seq_irq_holdoff),
      .i_flag_clear     (seq_flag_clear),
      .i_commit         (seq_commit),
      .i_quiesce        (seq_quiesce),
      .o_quiet          (chan_quiet),
      .i_core_hold      (core_retired[CORES-1:0]),
      .i_mask           (core_mask[CORES-1:0]),
      .o_cmp_a          (cmp_a),
      .o_cmp_b          (cmp_b),
      .o_cmp_c          (cmp_c),
      .i_admit          (fence_admit),
      .i_fence_open     (fence_open_all),
      .o_fwd_aw_valid   (fwd_aw_valid),
      .o_fwd_aw         (fwd_aw),
      .o_fwd_w_valid    (fwd_w_valid),
      .o_fwd_w          (fwd_w),
      .o_fwd_ar_valid   (fwd_ar_valid),
      .o_fwd_ar         (fwd_ar),
      .o_fwd_differ     (fwd_differ),
      .i_aw_credit      (cbuf_aw_credit),
      .i_w_credit       (cbuf_w_credit),
      .i_ar_credit      (cbuf_ar_credit),
      .i_aw_hold        (cbuf_aw_hold),
      .i_b_valid        (cbuf_b_valid),
      .i_b              (cbuf_b),
      .o_b_ready        (chan_b_ready),
      .i_r_valid        (cbuf_r_valid),
      .i_r              (cbuf_r),
      .o_r_ready        (chan_r_ready),
      .i_region_base    (region_base),
      .i_region_limit   (region_limit),
      .i_region_en      (region_en),
      .o_ni_pending     (ni_pending),
      .i_ni_allow       (seq_ni_allow),
      .i_save_src       (save_src),
      .o_tcm_req        (tcm_req),
      .o_tcm_copy       (tcm_copy),
      .i_tcm_ready      (tcm_ready),
      .i_tcm_code       (tcm_code),
      .o_save_valid     (save_valid),
      .o_save           (save_word),
      .i_save_enable    (ckpt_cap_open),
      .i_rest           (ckpt_rest),
      .o_rest_ready     (chan_rest_ready),
      .o_halted         (chan_halted),
      .o_idle           (chan_idle),
      .o_split_req      (split_req),
      .i_split_rsp      (split_rsp),
      .o_src_tcm_rd     (src_tcm_rd),
      .o_src_rest_ce    (src_rest_ce),
      .o_src_rest_ue    (src_rest_ue)
  );

  // ==========================================================================
  // Duplicated comparator and fence gate
  // ==========================================================================

  hwd_cmp #(
      .CORES(CORES)
  ) u_cmp (
      .i_clk                (i_clk),
      .i_rst_n              (block_rst_n_r),
      .i_a                  (cmp_a),
      .i_b                  (cmp_b),
      .i_c                  (cmp_c),
      .i_mask               (core_mask_cmp),
      .o_minor              (cmp_minor),
      .i_test_start         (seq_test_start),
      .i_test_abort         (cmp_test_abort),
      .o_test_busy          (cmp_test_busy),
      .o_test_done          (cmp_test_done),
      .o_test_pass          (cmp_test_pass),
      .o_alarm              (cmp_alarm),
      .o_src_alarm          (src_cmp_alarm),
      .o_src_test           (src_selftest),
      .o_test_failed        (cmp_test_failed),
      .o_gate_test          (cmp_gate_test),
      .i_gate_probe         (fence_gate_probe),
      .o_fence_reopen       (cmp_fence_reopen),
      .o_fence_failstop     (cmp_fence_failstop),
      .o_fence_close        (cmp_fence_close),
      .o_fence_failstop_test(cmp_fence_failstop_test),
      .o_check_test         (check_test),
      .o_check_a            (check_a),
      .o_check_b            (check_b),
      .i_check_diff         (check_differ)
  );

  // A recover request or a fail-stop ends the self-test without a verdict
  assign cmp_test_abort = fcu_recover_req | failstop_any;

  // The self-test drives the fence terms on the lines that the fence reads
  for (genvar copy = 0; copy < 2; copy++) begin : g_fence_term
    assign fence_reopen[copy]   = seq_reopen[copy] | cmp_fence_reopen[copy];
    assign fence_failstop[copy] = failstop[copy] | cmp_fence_failstop[copy];
  end

  assign fence_close = fcu_recover_req | cmp_fence_close;

  hwd_fence u_fence (
      .i_clk          (i_clk),
      .i_rst_n        (block_rst_n_r),
      .i_alarm        (cmp_alarm),
      .i_reopen       (fence_reopen),
      .i_failstop     (fence_failstop),
      .i_close        (fence_close),
      .i_recover      (fcu_recover_req),
      .i_test_active  (seq_test_active),
      .i_test_failstop(cmp_fence_failstop_test),
      .i_test_failed  (cmp_test_failed),
      .i_test_busy    (cmp_test_busy),
      .i_gate_test    (cmp_gate_test),
      .o_open         (fence_open),
      .o_admit        (fence_admit),
      .o_gate_probe   (fence_gate_probe),
      .o_failsafe     (o_failsafe),
      .o_src_fence    (src_fence)
  );

  assign fence_open_all = fence_open[0] & fence_open[1];

  // ==========================================================================
  // Epoch commit buffer
  // ==========================================================================

  // The buffer issues nothing in the cycle before fail-stop, because its
  // port registers would present the request in the first fail-stop cycle.
  assign cbuf_admit = {fence_admit[1] & ~failstop_next, fence_admit[0] & ~failstop_next};

  hwd_cbuf u_cbuf (
      .i_clk         (i_clk),
      .i_rst_n       (block_rst_n_r),
      .i_aw_valid    (fwd_aw_valid),
      .i_aw          (fwd_aw),
      .i_w_valid     (fwd_w_valid),
      .i_w           (fwd_w),
      .i_ar_valid    (fwd_ar_valid),
      .i_ar          (fwd_ar),
      .i_fwd_differ  (fwd_differ),
      .o_aw_credit   (cbuf_aw_credit),
      .o_w_credit    (cbuf_w_credit),
      .o_ar_credit   (cbuf_ar_credit),
      .o_aw_hold     (cbuf_aw_hold),
      .o_b_valid     (cbuf_b_valid),
      .o_b           (cbuf_b),
      .i_b_ready     (chan_b_ready),
      .o_r_valid     (cbuf_r_valid),
      .o_r           (cbuf_r),
      .i_r_ready     (chan_r_ready),
      .i_commit      (seq_commit),
      .i_discard     (seq_discard),
      .i_drain       (seq_drain),
      .o_drained     (cbuf_drained),
      .o_hw_close    (cbuf_hw_close),
      .o_release_idle(cbuf_release_idle),
      .o_empty       (cbuf_empty),
      .o_ni_busy     (cbuf_ni_busy),
      .o_ni_wait     (cbuf_ni_wait),
      .i_hw_bursts   (hw_bursts),
      .i_hw_beats    (hw_beats),
      .o_sys         (cbuf_sys_req),
      .i_sys         (cbuf_sys_rsp),
      .i_admit       (cbuf_admit),
      .i_failstop    (failstop_any),
      .o_src_ce      (src_cbuf_ce),
      .o_src_ue      (src_cbuf_ue),
      .o_src_port    (src_port_chk),
      .o_src_werr    (src_sys_werr),
      .o_src_replay  (src_replay)
  );

  // ==========================================================================
  // TCM controller and checkpoint engine
  // ==========================================================================

  hwd_tcm #(
      .CORES(CORES)
  ) u_tcm (
      .i_clk        (i_clk),
      .i_rst_n      (block_rst_n_r),
      .i_req        (tcm_req),
      .o_ready      (tcm_ready),
      .o_code       (tcm_code),
      .i_copy       (tcm_copy),
      .i_split      (split),
      .i_skew       (skew),
      .i_half_swap  (half_swap),
      .i_wr_block   (tcm_wr_block),
      .i_commit     (seq_commit),
      .i_replay     (seq_replay),
      .o_replay_done(tcm_replay_done),
      .i_undo_hw    (undo_hw_mark),
      .o_undo_hw    (tcm_undo_hw),
      .o_undo_count (tcm_undo_count),
      .i_scrub_en   (scrub_en),
      .i_alarm      (src_cmp_alarm),
      .i_check_test (check_test),
      .i_check_a    (check_a),
      .i_check_b    (check_b),
      .o_check_diff (check_differ),
      .o_src_ce     (src_tcm_ce),
      .o_src_ue     (src_tcm_ue),
      .o_src_undo   (src_undo_ue),
      .o_src_req    (src_tcm_req)
  );

  assign tcm_wr_block = ~fence_open_all | failstop_any;

  hwd_ckpt u_ckpt (
      .i_clk         (i_clk),
      .i_rst_n       (block_rst_n_r),
      .i_cap_start   (seq_cap_start),
      .i_save_valid  (save_valid),
      .i_save        (save_word),
      .o_cap_open    (ckpt_cap_open),
      .o_cap_done    (ckpt_cap_done),
      .o_cap_fail    (ckpt_cap_fail),
      .i_commit      (seq_commit),
      .i_abort       (seq_abort),
      .i_rest_start  (seq_rest_start),
      .o_rest        (ckpt_rest),
      .i_rest_ready  (chan_rest_ready),
      .o_rest_done   (ckpt_rest_done),
      .o_active      (ckpt_active),
      .o_active_words(ckpt_words),
      .o_stop        (ckpt_stop),
      .o_src_ce      (src_buffer_ce),
      .o_src_ue      (src_buffer_ue),
      .o_src_ctl     (src_ckpt_ctl),
      .o_src_cap     (src_ckpt_cap)
  );

  // Checkpoint sources from the buffer and the per-core decoders
  hwd_tr_cell u_ckpt_ce_cell (
      .i_a(src_buffer_ce),
      .i_b(src_rest_ce),
      .o_z(src_ckpt_ce)
  );

  hwd_tr_cell u_ckpt_ue_cell (
      .i_a(src_buffer_ue),
      .i_b(src_rest_ue),
      .o_z(src_ckpt_ue)
  );

  // ==========================================================================
  // Recovery and resynchronization sequencer
  // ==========================================================================


  // A restore word that a core's decoder finds uncorrectable stops as well
  assign ckpt_rest_stop = ckpt_stop | (src_rest_ue != TR_OK);

  hwd_rsq #(
      .CORES(CORES)
  ) u_rsq (
      .i_clk            (i_clk),
      .i_rst_n          (block_rst_n_r),
      .i_epoch_timer    (epoch_timer),
      .i_selftest_period(selftest_period),
      .i_fault_limit    (fault_limit),
      .i_clear_epochs   (clear_epochs),
      .i_skew_cfg       (skew_cfg),
      .i_sw_close       (sw_close),
      .i_cbuf_hw        (cbuf_hw_close),
      .i_undo_hw        (tcm_undo_hw),
      .i_ni_pending     (ni_pending),
      .i_halted         (chan_halted),
      .i_quiet          (chan_quiet),
      .i_idle           (chan_idle & split_idle),
      .i_cap_done       (ckpt_cap_done),
      .i_cap_fail       (ckpt_cap_fail),
      .i_rest_done      (ckpt_rest_done),
      .i_replay_done    (tcm_replay_done),
      .i_drained        (cbuf_drained),
      .i_release_idle   (cbuf_release_idle),
      .i_slot_wait      (cbuf_ni_wait),
      .i_test_done      (cmp_test_done),
      .i_test_pass      (cmp_test_pass),
      .i_recover_req    (fcu_recover_req),
      .i_failstop       (failstop_any),
      .i_ckpt_stop      (ckpt_rest_stop),
      .i_split_req      (split_req_cfg),
      .i_split_src      (lock_src_cfg),
      .i_selftest_req   (selftest_req),
      .o_halt_req       (seq_halt_req),
      .o_resume         (seq_resume),
      .o_core_rst_n     (seq_core_rst_n),
      .o_save_req       (seq_save_req),
      .o_quiesce        (seq_quiesce),
      .o_irq_holdoff    (seq_irq_holdoff),
      .o_flag_clear     (seq_flag_clear),
      .o_ni_allow       (seq_ni_allow),
      .o_skew           (skew),
      .o_test_start     (seq_test_start),
      .o_test_active    (seq_test_active),
      .o_reopen         (seq_reopen),
      .o_cap_start      (seq_cap_start),
      .o_commit         (seq_commit),
      .o_abort          (seq_abort),
      .o_rest_start     (seq_rest_start),
      .o_discard        (seq_discard),
      .o_drain          (seq_drain),
      .o_replay         (seq_replay),
      .o_split          (split),
      .o_half_swap      (half_swap),
      .o_save_src       (save_src),
      .o_src_rsq        (src_rsq),
      .o_src_drain      (src_drain),
      .o_failstop_req   (seq_failstop_req),
      .o_fault_count    (fault_count),
      .o_epoch_count    (epoch_count),
      .o_stall_cycles   (stall_cycles),
      .o_close_count    (close_count),
      .o_selftest_count (selftest_count),
      .o_recovery_count (recovery_count),
      .o_state          (seq_state),
      .i_minor          (cmp_minor),
      .o_mask_cmp       (core_mask_cmp),
      .o_mask           (core_mask),
      .o_core_hold      (core_retired),
      .o_src_minor      (src_minor),
      .o_src_retire     (src_retire),
      .o_fwd_count      (fwd_count),
      .o_resync_count   (resync_count)
  );

  // ==========================================================================
  // System port routing
  // ==========================================================================

  // Reset of each core as the channel gives it in split mode. It is formed
  // here from its sources, because the channel's own reset outputs share a
  // structure with the responses that the split ports return.
  logic split_core_rst_n[NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_split_reset
    assign split_core_rst_n[c] = seq_core_rst_n && !(CORES == 3 && core_retired[c]);
  end

  hwd_split u_split (
      .i_clk          (i_clk),
      .i_rst_n        (block_rst_n_r),
      .i_split        (split),
      .i_failstop     (failstop_any),
      .i_failstop_next(failstop_next),
      .i_core_rst_n   (split_core_rst_n),
      .i_cbuf_req     (cbuf_sys_req),
      .o_cbuf_rsp     (cbuf_sys_rsp),
      .i_split_req    (split_req),
      .o_split_rsp    (split_rsp),
      .o_sys_req      (sys_req),
      .i_sys_rsp      (sys_rsp),
      .o_idle         (split_idle)
  );

  // ==========================================================================
  // Fault sources
  // ==========================================================================

  hwd_sync #(
      .WIDTH      (2 * NUM_EXT_ALARM),
      .STAGES     (2),
      .RESET_VALUE({{NUM_EXT_ALARM{1'b1}}, {NUM_EXT_ALARM{1'b0}}})
  ) u_alarm_sync (
      .i_clk  (i_clk),
      .i_rst_n(block_rst_n_r),
      .i_d    ({i_alarm_t, i_alarm_f}),
      .o_q    ({alarm_t_sync, alarm_f_sync})
  );

  hwd_alarm_filter #(
      .PAIRS(NUM_EXT_ALARM)
  ) u_alarm_filter (
      .i_clk  (i_clk),
      .i_rst_n(block_rst_n_r),
      .i_t    (alarm_t_sync),
      .i_f    (alarm_f_sync),
      .o_alarm(alarm_ext)
  );

  always_comb begin
    for (int source = 0; source < NUM_SRC; source++) begin
      src[source] = TR_OK;
    end
    src[SRC_CMP0]     = src_cmp_alarm[0];
    src[SRC_CMP1]     = src_cmp_alarm[1];
    src[SRC_SELFTEST] = src_selftest;
    src[SRC_FENCE]    = src_fence;
    src[SRC_RSQ]      = src_rsq;
    src[SRC_TCM_CE]   = src_tcm_ce;
    src[SRC_TCM_UE]   = src_tcm_ue;
    src[SRC_UNDO_UE]  = src_undo_ue;
    src[SRC_CKPT_CE]  = src_ckpt_ce;
    src[SRC_CKPT_UE]  = src_ckpt_ue;
    src[SRC_CBUF_CE]  = src_cbuf_ce;
    src[SRC_CBUF_UE]  = src_cbuf_ue;
    src[SRC_PORT_CHK] = src_port_chk;
    src[SRC_DRAIN]    = src_drain;
    src[SRC_REPLAY]   = src_replay;
    src[SRC_SYS_WERR] = src_sys_werr;
    src[SRC_REG]      = src_reg;
    src[SRC_REG_CE]   = src_reg_ce;
    src[SRC_WDT]      = src_wdt;
    src[SRC_CLKMON]   = src_clkmon;
    src[SRC_REF_RST]  = src_ref_rst;
    src[SRC_REF_STOP] = src_ref_stop;
    src[SRC_TCM_RD]   = src_tcm_rd;
    src[SRC_TCM_REQ]  = src_tcm_req;
    src[SRC_CKPT_CTL] = src_ckpt_ctl;
    src[SRC_CKPT_CAP] = src_ckpt_cap;
    for (int core = 0; core < MAX_CORES; core++) begin
      src[SRC_MINOR0+core]  = src_minor[core];
      src[SRC_RETIRE0+core] = src_retire[core];
    end
    for (int alarm = 0; alarm < NUM_EXT_ALARM; alarm++) begin
      src[SRC_EXT0+alarm] = alarm_ext[alarm];
    end
  end

  // ==========================================================================
  // Fault collection and control unit
  // ==========================================================================

  hwd_fcu u_fcu (
      .i_clk          (i_clk),
      .i_rst_n        (block_rst_n_r),
      .i_src          (src),
      .i_react        (react),
      .i_select       (select),
      .i_select_check (select_check),
      .i_inject       (inject),
      .i_stop_check   (stop_check),
      .i_gate_inject  (gate_inject),
      .i_gate_check   (gate_check),
      .i_repair_hold  (repair_hold),
      .i_sweep_period (selftest_period),
      .o_sweep        (sweep),
      .o_sweep_spread (sweep_spread),
      .o_sweep_select (sweep_select),
      .o_sweep_inject (sweep_inject),
      .o_sweep_flip   (sweep_flip),
      .o_sweep_walk   (sweep_walk),
      .o_sweep_hold   (sweep_hold),
      .o_check_sweep  (check_sweep),
      .o_check_spread (check_spread),
      .o_check_select (check_select),
      .o_check_inject (check_inject),
      .o_check_flip   (check_flip),
      .o_check_walk   (check_walk),
      .o_check_hold   (check_hold),
      .i_status_clear (status_clear),
      .i_failstop_req (seq_failstop_req),
      .o_status       (fcu_status),
      .o_first_valid  (fcu_first_valid),
      .o_first_src    (fcu_first_src),
      .o_irq          (o_irq),
      .o_nmi          (o_nmi),
      .o_recover_req  (fcu_recover_req),
      .o_failstop     (failstop),
      .o_failstop_next(failstop_next)
  );

  assign failstop_any = failstop[0] | failstop[1];

  // ==========================================================================
  // Register block, watchdog and clock monitor
  // ==========================================================================

  hwd_regs #(
      .CORES(CORES)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (block_rst_n_r),
      .i_apb_rst_n      (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (o_prdata),
      .o_pready         (apb_ready),
      .o_pslverr        (apb_slverr),
      .o_skew           (skew_cfg),
      .o_epoch_timer    (epoch_timer),
      .o_fault_limit    (fault_limit),
      .o_clear_epochs   (clear_epochs),
      .o_hw_bursts      (hw_bursts),
      .o_hw_beats       (hw_beats),
      .o_undo_hw        (undo_hw_mark),
      .o_selftest_period(selftest_period),
      .o_scrub_en       (scrub_en),
      .o_split_req      (split_req_cfg),
      .o_lock_src       (lock_src_cfg),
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
      .i_sweep_hold     (sweep_hold),
      .i_check_sweep    (check_sweep),
      .i_check_spread   (check_spread),
      .i_check_select   (check_select),
      .i_check_inject   (check_inject),
      .i_check_flip     (check_flip),
      .i_check_walk     (check_walk),
      .i_check_hold     (check_hold),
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
      .i_mode           (split),
      .i_failstop       (failstop_any),
      .i_fence_open     (fence_open_all),
      .i_active_ckpt    (ckpt_active),
      .i_seq_state      (seq_state),
      .i_fault_count    (fault_count),
      .i_ckpt_words     (ckpt_words),
      .i_fcu_status     (fcu_status),
      .i_first_valid    (fcu_first_valid),
      .i_first_src      (fcu_first_src),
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

  hwd_wdt u_wdt (
      .i_clk       (i_clk),
      .i_rst_n     (block_rst_n_r),
      .i_ref_clk   (i_ref_clk),
      .i_ref_rst_n (i_ref_rst_n),
      .i_enable    (wdt_enable),
      .i_window_min(wdt_min),
      .i_window_max(wdt_max),
      .i_kick      (wdt_kick),
      .i_bad_kick  (wdt_bad_kick),
      .i_ref_quiet (ref_quiet),
      .o_src_wdt   (src_wdt)
  );

  hwd_clkmon u_clkmon (
      .i_clk         (i_clk),
      .i_rst_n       (block_rst_n_r),
      .i_ref_clk     (i_ref_clk),
      .i_ref_rst_n   (i_ref_rst_n),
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

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_forward_in_test :
  assert property (@(posedge i_clk) disable iff (!block_rst_n_r)
      cmp_test_busy |-> !(fwd_aw_valid || fwd_w_valid || fwd_ar_valid || save_valid));

  a_split_with_empty_buffer :
  assert property (@(posedge i_clk) disable iff (!block_rst_n_r) $rose(
      split
  ) |-> cbuf_empty && !cbuf_ni_busy);

  a_undo_log_bounded :
  assert property (@(posedge i_clk) disable iff (!block_rst_n_r) int'(tcm_undo_count) <= UNDO_ENTRIES);

  a_ports_closed_in_reset :
  assert property (@(posedge i_clk) !port_rst_n |->
      !(o_c0_awready || o_c0_wready || o_c0_arready || o_c0_tcm_ready || o_c0_save_ready ||
        o_c1_awready || o_c1_wready || o_c1_arready || o_c1_tcm_ready || o_c1_save_ready ||
        o_c0_bvalid || o_c0_rvalid || o_c0_rest_valid || o_c1_bvalid || o_c1_rvalid ||
        o_c1_rest_valid || o_s0_awvalid || o_s0_wvalid || o_s0_arvalid || o_s0_bready ||
        o_s0_rready || o_s1_awvalid || o_s1_wvalid || o_s1_arvalid || o_s1_bready || o_s1_rready ||
        o_pready || o_c0_rst_n || o_c1_rst_n));

  a_failstop_holds_cores :
  assert property (@(posedge i_clk) disable iff (!block_rst_n_r) failstop_any |-> ##2 !seq_core_rst_n);

  // The system port valids are gathered into vectors, because Verilator
  // takes the history of a net declared in a loop from another instance.
  logic [NUM_CORES-1:0] stop_aw_valid;
  logic [NUM_CORES-1:0] stop_ar_valid;

  // Nothing new leaves a system port in fail-stop. A W burst may still start
  // there for an AW that was taken into the port before, because that burst
  // must complete with zero strobes.
  for (genvar port = 0; port < NUM_CORES; port++) begin : g_stop_check
    logic aw_taken;
    logic w_first;
    logic w_held_q;
    logic aw_held_q;
    logic w_inside_q;
    int   bursts_owed_q;

    assign stop_aw_valid[port] = sys_req[port].aw_valid;
    assign stop_ar_valid[port] = sys_req[port].ar_valid;
    assign aw_taken = split ? split_req[port].aw_valid && split_rsp[port].aw_ready
                            : sys_req[port].aw_valid && !aw_held_q;
    assign w_first = sys_req[port].w_valid && !w_inside_q && !w_held_q;

    always_ff @(posedge i_clk) begin
      if (!block_rst_n_r) begin
        w_held_q      <= 1'b0;
        aw_held_q     <= 1'b0;
        w_inside_q    <= 1'b0;
        bursts_owed_q <= 0;
      end else begin
        w_held_q      <= sys_req[port].w_valid && !sys_rsp[port].w_ready;
        aw_held_q     <= sys_req[port].aw_valid && !sys_rsp[port].aw_ready;
        bursts_owed_q <= bursts_owed_q + int'(aw_taken) - int'(w_first);
        if (sys_req[port].w_valid && sys_rsp[port].w_ready) begin
          w_inside_q <= !sys_req[port].w.last;
        end
      end
    end

    a_failstop_no_new_request :
    assert property (@(posedge i_clk) disable iff (!block_rst_n_r) failstop_any |-> !$rose(
        stop_aw_valid[port]
    ) && !$rose(
        stop_ar_valid[port]
    ));

    a_failstop_no_new_write :
    assert property (@(posedge i_clk) disable iff (!block_rst_n_r)
        failstop_any && w_first |-> bursts_owed_q + int'(aw_taken) > 0);
  end

  // A core held in reset in split mode sees no response valid
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_split_reset_check
    a_split_no_response_in_reset :
    assert property (@(posedge i_clk) disable iff (!block_rst_n_r)
        split && !core_rst_n[c] |-> !core_rsp[c].b_valid && !core_rsp[c].r_valid);
  end

  // The pair build names no minority and never sets a core aside
  if (CORES == 2) begin : g_pair_checks
    a_no_minority_of_two :
    assert property (@(posedge i_clk) disable iff (!block_rst_n_r)
        cmp_minor[0] == '0 && cmp_minor[1] == '0);

    a_no_core_masked :
    assert property (@(posedge i_clk) disable iff (!block_rst_n_r)
        core_mask_cmp[0] == '0 && core_mask_cmp[1] == '0);
  end
`endif

endmodule

// ============================================================================
// hwd_chan_cop.sv  Request and result buffers of one coprocessor port
// ============================================================================

module hwd_chan_cop
  import hwd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Conditions as seen by the core
    input logic i_core_rst_n,
    input logic i_halt_req,
    input logic i_quiesce,

    // Core side
    input  cop_down_t i_core,
    output cop_up_t   o_core,

    // Coprocessor side
    output cop_down_t o_cop,
    input  cop_up_t   i_cop
);

  // ==========================================================================
  // Gating
  // ==========================================================================
  // The coprocessor side follows the reset alone, so a request already
  // presented stays presented through a halt or a quiesce.
  logic run;
  logic take_request;
  logic give_result;

  assign run          = i_rst_n & i_core_rst_n;
  assign take_request = run & !i_halt_req & !i_quiesce;
  assign give_result  = run & !i_quiesce;

  // ==========================================================================
  // Request buffer
  // ==========================================================================
  hwd_cop_buf #(
      .WIDTH(COP_REQ_W)
  ) u_request (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (!run),
      .i_take_allow(take_request),
      .i_valid     (i_core.valid),
      .i_data      (i_core.req),
      .o_ready     (o_core.ready),
      .i_give_allow(run),
      .o_valid     (o_cop.valid),
      .o_data      (o_cop.req),
      .i_ready     (i_cop.ready)
  );

  // ==========================================================================
  // Result buffer
  // ==========================================================================
  hwd_cop_buf #(
      .WIDTH(COP_RSP_W)
  ) u_result (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (!run),
      .i_take_allow(run),
      .i_valid     (i_cop.rvalid),
      .i_data      (i_cop.rsp),
      .o_ready     (o_cop.rready),
      .i_give_allow(give_result),
      .o_valid     (o_core.rvalid),
      .o_data      (o_core.rsp),
      .i_ready     (i_core.rready)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_quiet_in_reset :
  assert property (!run |-> !o_core.ready && !o_core.rvalid && !o_cop.valid && !o_cop.rready);

  a_no_request_in_halt :
  assert property (i_halt_req |-> !o_core.ready);

  a_quiet_in_quiesce :
  assert property (i_quiesce |-> !o_core.ready);

  a_no_result_shown_in_quiesce :
  assert property (disable iff (!run) $rose(o_core.rvalid) |-> !i_quiesce);

  a_empty_after_reset :
  assert property (!run |=> !o_cop.valid && !o_core.rvalid);

  a_request_payload_zero :
  assert property (!o_cop.valid |-> o_cop.req == '0);

  a_result_payload_zero :
  assert property (!o_core.rvalid |-> o_core.rsp == '0);
`endif

endmodule

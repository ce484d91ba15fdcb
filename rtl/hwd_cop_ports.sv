// ============================================================================
// hwd_cop_ports.sv  Coprocessor port packing of the top
// ============================================================================

module hwd_cop_ports
  import hwd_pkg::*;
#(
    parameter int CORES = 2
) (
    // Port enable from the reset stage
    input  logic                       i_port_rst_n,
    // Core 0 coprocessor port
    input  logic                       i_c0_cop_valid,
    output logic                       o_c0_cop_ready,
    input  logic      [  COP_OP_W-1:0] i_c0_cop_op,
    input  logic      [ COP_TAG_W-1:0] i_c0_cop_tag,
    input  logic      [COP_DATA_W-1:0] i_c0_cop_src_a,
    input  logic      [COP_DATA_W-1:0] i_c0_cop_src_b,
    output logic                       o_c0_cop_rvalid,
    input  logic                       i_c0_cop_rready,
    output logic      [ COP_TAG_W-1:0] o_c0_cop_rtag,
    output logic      [COP_DATA_W-1:0] o_c0_cop_rdata,
    output logic                       o_c0_cop_rerr,
    // Core 1 coprocessor port
    input  logic                       i_c1_cop_valid,
    output logic                       o_c1_cop_ready,
    input  logic      [  COP_OP_W-1:0] i_c1_cop_op,
    input  logic      [ COP_TAG_W-1:0] i_c1_cop_tag,
    input  logic      [COP_DATA_W-1:0] i_c1_cop_src_a,
    input  logic      [COP_DATA_W-1:0] i_c1_cop_src_b,
    output logic                       o_c1_cop_rvalid,
    input  logic                       i_c1_cop_rready,
    output logic      [ COP_TAG_W-1:0] o_c1_cop_rtag,
    output logic      [COP_DATA_W-1:0] o_c1_cop_rdata,
    output logic                       o_c1_cop_rerr,
    // Core 2 coprocessor port
    input  logic                       i_c2_cop_valid,
    output logic                       o_c2_cop_ready,
    input  logic      [  COP_OP_W-1:0] i_c2_cop_op,
    input  logic      [ COP_TAG_W-1:0] i_c2_cop_tag,
    input  logic      [COP_DATA_W-1:0] i_c2_cop_src_a,
    input  logic      [COP_DATA_W-1:0] i_c2_cop_src_b,
    output logic                       o_c2_cop_rvalid,
    input  logic                       i_c2_cop_rready,
    output logic      [ COP_TAG_W-1:0] o_c2_cop_rtag,
    output logic      [COP_DATA_W-1:0] o_c2_cop_rdata,
    output logic                       o_c2_cop_rerr,
    // Coprocessor 0
    output logic                       o_cp0_rst_n,
    output logic                       o_cp0_valid,
    input  logic                       i_cp0_ready,
    output logic      [  COP_OP_W-1:0] o_cp0_op,
    output logic      [ COP_TAG_W-1:0] o_cp0_tag,
    output logic      [COP_DATA_W-1:0] o_cp0_src_a,
    output logic      [COP_DATA_W-1:0] o_cp0_src_b,
    input  logic                       i_cp0_rvalid,
    output logic                       o_cp0_rready,
    input  logic      [ COP_TAG_W-1:0] i_cp0_rtag,
    input  logic      [COP_DATA_W-1:0] i_cp0_rdata,
    input  logic                       i_cp0_rerr,
    // Coprocessor 1
    output logic                       o_cp1_rst_n,
    output logic                       o_cp1_valid,
    input  logic                       i_cp1_ready,
    output logic      [  COP_OP_W-1:0] o_cp1_op,
    output logic      [ COP_TAG_W-1:0] o_cp1_tag,
    output logic      [COP_DATA_W-1:0] o_cp1_src_a,
    output logic      [COP_DATA_W-1:0] o_cp1_src_b,
    input  logic                       i_cp1_rvalid,
    output logic                       o_cp1_rready,
    input  logic      [ COP_TAG_W-1:0] i_cp1_rtag,
    input  logic      [COP_DATA_W-1:0] i_cp1_rdata,
    input  logic                       i_cp1_rerr,
    // Coprocessor 2
    output logic                       o_cp2_rst_n,
    output logic                       o_cp2_valid,
    input  logic                       i_cp2_ready,
    output logic      [  COP_OP_W-1:0] o_cp2_op,
    output logic      [ COP_TAG_W-1:0] o_cp2_tag,
    output logic      [COP_DATA_W-1:0] o_cp2_src_a,
    output logic      [COP_DATA_W-1:0] o_cp2_src_b,
    input  logic                       i_cp2_rvalid,
    output logic                       o_cp2_rready,
    input  logic      [ COP_TAG_W-1:0] i_cp2_rtag,
    input  logic      [COP_DATA_W-1:0] i_cp2_rdata,
    input  logic                       i_cp2_rerr,
    // Core-side bundles
    output cop_down_t                  o_core_cop     [CORES],
    input  cop_up_t                    i_core_cop     [CORES],
    input  logic                       i_core_rst_n   [CORES],
    // Coprocessor-side bundles
    input  cop_down_t                  i_cop          [CORES],
    output cop_up_t                    o_cop          [CORES]
);

  // ==========================================================================
  // Cores 0 and 1
  // ==========================================================================
  // A payload is masked with its valid, so it is 0 whenever the valid is,
  // including the first cycle of a block reset.

  // Core 0 requests and result ready
  assign o_core_cop[0].valid = i_c0_cop_valid;
  assign o_core_cop[0].req.op = i_c0_cop_op;
  assign o_core_cop[0].req.tag = i_c0_cop_tag;
  assign o_core_cop[0].req.src_a = i_c0_cop_src_a;
  assign o_core_cop[0].req.src_b = i_c0_cop_src_b;
  assign o_core_cop[0].rready = i_c0_cop_rready;

  // Core 0 request ready and results
  assign o_c0_cop_ready = i_core_cop[0].ready & i_port_rst_n;
  assign o_c0_cop_rvalid = i_core_cop[0].rvalid & i_port_rst_n;
  assign o_c0_cop_rtag = i_core_cop[0].rsp.tag & {COP_TAG_W{i_port_rst_n}};
  assign o_c0_cop_rdata = i_core_cop[0].rsp.data & {COP_DATA_W{i_port_rst_n}};
  assign o_c0_cop_rerr = i_core_cop[0].rsp.err & i_port_rst_n;

  // Coprocessor 0 requests and result ready
  assign o_cp0_rst_n = i_core_rst_n[0] & i_port_rst_n;
  assign o_cp0_valid = i_cop[0].valid & i_port_rst_n;
  assign o_cp0_op = i_cop[0].req.op & {COP_OP_W{i_port_rst_n}};
  assign o_cp0_tag = i_cop[0].req.tag & {COP_TAG_W{i_port_rst_n}};
  assign o_cp0_src_a = i_cop[0].req.src_a & {COP_DATA_W{i_port_rst_n}};
  assign o_cp0_src_b = i_cop[0].req.src_b & {COP_DATA_W{i_port_rst_n}};
  assign o_cp0_rready = i_cop[0].rready & i_port_rst_n;

  // Coprocessor 0 request ready and results
  assign o_cop[0].ready = i_cp0_ready;
  assign o_cop[0].rvalid = i_cp0_rvalid;
  assign o_cop[0].rsp.tag = i_cp0_rtag;
  assign o_cop[0].rsp.data = i_cp0_rdata;
  assign o_cop[0].rsp.err = i_cp0_rerr;

  // Core 1 requests and result ready
  assign o_core_cop[1].valid = i_c1_cop_valid;
  assign o_core_cop[1].req.op = i_c1_cop_op;
  assign o_core_cop[1].req.tag = i_c1_cop_tag;
  assign o_core_cop[1].req.src_a = i_c1_cop_src_a;
  assign o_core_cop[1].req.src_b = i_c1_cop_src_b;
  assign o_core_cop[1].rready = i_c1_cop_rready;

  // Core 1 request ready and results
  assign o_c1_cop_ready = i_core_cop[1].ready & i_port_rst_n;
  assign o_c1_cop_rvalid = i_core_cop[1].rvalid & i_port_rst_n;
  assign o_c1_cop_rtag = i_core_cop[1].rsp.tag & {COP_TAG_W{i_port_rst_n}};
  assign o_c1_cop_rdata = i_core_cop[1].rsp.data & {COP_DATA_W{i_port_rst_n}};
  assign o_c1_cop_rerr = i_core_cop[1].rsp.err & i_port_rst_n;

  // Coprocessor 1 requests and result ready
  assign o_cp1_rst_n = i_core_rst_n[1] & i_port_rst_n;
  assign o_cp1_valid = i_cop[1].valid & i_port_rst_n;
  assign o_cp1_op = i_cop[1].req.op & {COP_OP_W{i_port_rst_n}};
  assign o_cp1_tag = i_cop[1].req.tag & {COP_TAG_W{i_port_rst_n}};
  assign o_cp1_src_a = i_cop[1].req.src_a & {COP_DATA_W{i_port_rst_n}};
  assign o_cp1_src_b = i_cop[1].req.src_b & {COP_DATA_W{i_port_rst_n}};
  assign o_cp1_rready = i_cop[1].rready & i_port_rst_n;

  // Coprocessor 1 request ready and results
  assign o_cop[1].ready = i_cp1_ready;
  assign o_cop[1].rvalid = i_cp1_rvalid;
  assign o_cop[1].rsp.tag = i_cp1_rtag;
  assign o_cop[1].rsp.data = i_cp1_rdata;
  assign o_cop[1].rsp.err = i_cp1_rerr;

  // ==========================================================================
  // Core 2
  // ==========================================================================
  if (CORES == 3) begin : g_core2
    // Core 2 requests and result ready
    assign o_core_cop[2].valid = i_c2_cop_valid;
    assign o_core_cop[2].req.op = i_c2_cop_op;
    assign o_core_cop[2].req.tag = i_c2_cop_tag;
    assign o_core_cop[2].req.src_a = i_c2_cop_src_a;
    assign o_core_cop[2].req.src_b = i_c2_cop_src_b;
    assign o_core_cop[2].rready = i_c2_cop_rready;

    // Core 2 request ready and results
    assign o_c2_cop_ready = i_core_cop[2].ready & i_port_rst_n;
    assign o_c2_cop_rvalid = i_core_cop[2].rvalid & i_port_rst_n;
    assign o_c2_cop_rtag = i_core_cop[2].rsp.tag & {COP_TAG_W{i_port_rst_n}};
    assign o_c2_cop_rdata = i_core_cop[2].rsp.data & {COP_DATA_W{i_port_rst_n}};
    assign o_c2_cop_rerr = i_core_cop[2].rsp.err & i_port_rst_n;

    // Coprocessor 2 requests and result ready
    assign o_cp2_rst_n = i_core_rst_n[2] & i_port_rst_n;
    assign o_cp2_valid = i_cop[2].valid & i_port_rst_n;
    assign o_cp2_op = i_cop[2].req.op & {COP_OP_W{i_port_rst_n}};
    assign o_cp2_tag = i_cop[2].req.tag & {COP_TAG_W{i_port_rst_n}};
    assign o_cp2_src_a = i_cop[2].req.src_a & {COP_DATA_W{i_port_rst_n}};
    assign o_cp2_src_b = i_cop[2].req.src_b & {COP_DATA_W{i_port_rst_n}};
    assign o_cp2_rready = i_cop[2].rready & i_port_rst_n;

    // Coprocessor 2 request ready and results
    assign o_cop[2].ready = i_cp2_ready;
    assign o_cop[2].rvalid = i_cp2_rvalid;
    assign o_cop[2].rsp.tag = i_cp2_rtag;
    assign o_cop[2].rsp.data = i_cp2_rdata;
    assign o_cop[2].rsp.err = i_cp2_rerr;
  end else begin : g_core2_tie
    // Core 2 and its coprocessor held in reset
    assign o_c2_cop_ready = '0;
    assign o_c2_cop_rvalid = '0;
    assign o_c2_cop_rtag = '0;
    assign o_c2_cop_rdata = '0;
    assign o_c2_cop_rerr = '0;
    assign o_cp2_rst_n = '0;
    assign o_cp2_valid = '0;
    assign o_cp2_op = '0;
    assign o_cp2_tag = '0;
    assign o_cp2_src_a = '0;
    assign o_cp2_src_b = '0;
    assign o_cp2_rready = '0;
  end

endmodule

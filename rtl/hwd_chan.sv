// ============================================================================
// hwd_chan.sv  Channel port unit
// ============================================================================

module hwd_chan
  import hwd_pkg::*;
#(
    parameter int CORES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cores
    input  core_out_t               i_core_out       [    CORES],
    input  logic      [NUM_IRQ-1:0] i_soc_irq        [NUM_CORES],
    input  logic                    i_soc_dbg_req    [NUM_CORES],
    output axi_rsp_t                o_core_rsp       [    CORES],
    output tcm_rsp_t                o_core_tcm       [    CORES],
    output logic      [NUM_IRQ-1:0] o_core_irq       [    CORES],
    output logic                    o_core_dbg_req   [    CORES],
    output logic                    o_core_irq_hold  [    CORES],
    output logic                    o_core_halt_req  [    CORES],
    output logic                    o_core_resume    [    CORES],
    output logic                    o_core_rst_n     [    CORES],
    output logic                    o_core_save_req  [    CORES],
    output logic                    o_core_save_ready[    CORES],
    output stream_t                 o_core_rest      [    CORES],
    output cop_up_t                 o_core_cop       [    CORES],

    // Coprocessors
    output cop_down_t o_cop[CORES],
    input  cop_up_t   i_cop[CORES],

    // Mode and sequencer controls
    input  logic              i_split,
    input  logic [SKEW_W-1:0] i_skew,
    input  logic              i_halt_req,
    input  logic              i_resume,
    input  logic              i_core_rst_n,
    input  logic              i_save_req,
    input  logic              i_irq_holdoff,
    input  logic              i_flag_clear,
    input  logic              i_commit,
    input  logic              i_quiesce,
    output logic              o_quiet,
    input  logic [ CORES-1:0] i_core_hold,
    input  logic [ CORES-1:0] i_mask,

    // Comparators and fence
    output logic [CMP_W-1:0] o_cmp_a,
    output logic [CMP_W-1:0] o_cmp_b,
    output logic [CMP_W-1:0] o_cmp_c,
    input  logic             i_admit     [NUM_CORES],
    input  logic             i_fence_open,

    // Commit buffer
    output logic    o_fwd_aw_valid,
    output fwd_ax_t o_fwd_aw,
    output logic    o_fwd_w_valid,
    output fwd_w_t  o_fwd_w,
    output logic    o_fwd_ar_valid,
    output fwd_ax_t o_fwd_ar,
    output logic    o_fwd_differ,
    input  logic    i_aw_credit,
    input  logic    i_w_credit,
    input  logic    i_ar_credit,
    input  logic    i_aw_hold,
    input  logic    i_b_valid,
    input  axi_b_t  i_b,
    output logic    o_b_ready,
    input  logic    i_r_valid,
    input  axi_r_t  i_r,
    output logic    o_r_ready,

    // Non-idempotent regions
    input  logic [AXI_ADDR_W-1:REGION_GRAIN] i_region_base [NUM_REGIONS],
    input  logic [AXI_ADDR_W-1:REGION_GRAIN] i_region_limit[NUM_REGIONS],
    input  logic [          NUM_REGIONS-1:0] i_region_en,
    output logic                             o_ni_pending,
    input  logic                             i_ni_allow,

    // TCM
    output tcm_req_t  o_tcm_req  [NUM_CORES],
    output tcm_req_t  o_tcm_copy,
    input  logic      i_tcm_ready[NUM_CORES],
    input  tcm_code_t i_tcm_code [NUM_CORES],

    // Checkpoint engine
    output logic       o_save_valid,
    output fwd_save_t  o_save,
    input  logic       i_save_enable,
    input  logic       i_save_src,
    input  rest_code_t i_rest,
    output logic       o_rest_ready,

    // Status
    output logic o_halted,
    output logic o_idle,

    // Split mode system ports
    output axi_req_t o_split_req[NUM_CORES],
    input  axi_rsp_t i_split_rsp[NUM_CORES],

    // Fault sources
    output tr_t o_src_tcm_rd,
    output tr_t o_src_rest_ce,
    output tr_t o_src_rest_ue
);

  localparam int NI_W = 2;
  localparam int COPIES = (CORES == 3) ? 3 : 1;

  // ==========================================================================
  // Mode
  // ==========================================================================
  // Split mode runs without skew, so core 0's staged vector is its live one.
  logic              lock;
  logic [SKEW_W-1:0] skew;
  logic              core0_rst_n;
  logic              save_core1;
  logic              line_src;

  assign lock        = !i_split;
  assign skew        = (CORES == 3 || i_split) ? '0 : i_skew;
  assign core0_rst_n = i_rst_n & i_core_rst_n;
  assign save_core1  = i_split & i_save_src;
  assign line_src    = lock & i_save_src;

  logic core_hold[CORES];

  // A retired core is held in reset beyond the common reset. In split mode
  // its requests are dropped before its system port and TCM half.
  for (genvar c = 0; c < CORES; c++) begin : g_hold
    if (CORES == 3) begin : g_retire
      assign core_hold[c] = i_core_hold[c];
    end else begin : g_none
      assign core_hold[c] = 1'b0;
    end
  end

  // ==========================================================================
  // Request record
  // ==========================================================================
  // After a rollback the restored taken flags predate every fall of the lines
  // since the last commit. Showing those lines low under the hold-off lets
  // the cores clear the flags before they take requests again.
  logic [NUM_IRQ-1:0] hide_irq;
  logic               hide_dbg;
  logic [NUM_IRQ-1:0] line_irq;
  logic               line_dbg_req;

  hwd_chan_record u_record (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_commit  (i_commit),
      .i_hold    (lock & i_irq_holdoff),
      .i_irq     (i_soc_irq[i_save_src]),
      .i_dbg_req (i_soc_dbg_req[i_save_src]),
      .o_hide_irq(hide_irq),
      .o_hide_dbg(hide_dbg)
  );

  assign line_irq     = i_soc_irq[line_src] & ~hide_irq;
  assign line_dbg_req = i_soc_dbg_req[line_src] & !hide_dbg;

  // ==========================================================================
  // TCM votes
  // ==========================================================================
  // The port unit serves core 0 with two cores. With three it takes the TCM
  // first majority, and core 1's request is replaced by the second majority,
  // registered, as the check copy. The two instances read the same core
  // outputs but share no gate.
  /* verilator lint_off UNUSEDSIGNAL */
  core_out_t port_view;
  /* verilator lint_on UNUSEDSIGNAL */

  if (CORES == 3) begin : g_tcm_vote
    // Both majorities are kept, so that synthesis does not share the gates
    // of the two instances.
    (* keep *)
    core_out_t port_vote;
    (* keep *)
    tcm_req_t  tcm_second;
    (* keep *)
    tcm_req_t  tcm_second_r;

    hwd_chan_vote #(
        .WIDTH($bits(core_out_t))
    ) u_tcm_first (
        .i_a(i_core_out[0]),
        .i_b(i_core_out[1]),
        .i_c(i_core_out[2]),
        .o_z(port_vote)
    );

    hwd_chan_vote #(
        .WIDTH($bits(tcm_req_t))
    ) u_tcm_second (
        .i_a(i_core_out[0].tcm),
        .i_b(i_core_out[1].tcm),
        .i_c(i_core_out[2].tcm),
        .o_z(tcm_second)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tcm_second_r <= '0;
      end else begin
        tcm_second_r <= tcm_second;
      end
    end

    assign port_view  = !i_split ? port_vote : core_hold[0] ? '0 : i_core_out[0];
    assign o_tcm_copy = tcm_second_r;
  end else begin : g_tcm_copy
    assign port_view  = i_core_out[0];
    assign o_tcm_copy = i_core_out[1].tcm;
  end

  // ==========================================================================
  // Core 0 port
  // ==========================================================================
  // Pages for the region decode, each core's own with three cores
  logic [AXI_ADDR_W-1:REGION_GRAIN] region_aw_page[COPIES];
  logic [AXI_ADDR_W-1:REGION_GRAIN] region_ar_page[COPIES];

  if (CORES == 3) begin : g_region_pages
    for (genvar c = 0; c < CORES; c++) begin : g_page
      assign region_aw_page[c] = i_core_out[c].axi.aw.addr[AXI_ADDR_W-1:REGION_GRAIN];
      assign region_ar_page[c] = i_core_out[c].axi.ar.addr[AXI_ADDR_W-1:REGION_GRAIN];
    end
  end else begin : g_region_port
    assign region_aw_page[0] = port_view.axi.aw.addr[AXI_ADDR_W-1:REGION_GRAIN];
    assign region_ar_page[0] = port_view.axi.ar.addr[AXI_ADDR_W-1:REGION_GRAIN];
  end

  axi_rsp_t   port_rsp;
  logic       port_aw_ni;
  logic       port_ar_ni;
  logic       port_tcm_ready;
  logic       port_save_ready;
  rest_code_t port_rest;
  axi_rsp_t   copy_rsp        [COPIES];
  logic       copy_tcm_ready  [COPIES];
  logic       copy_save_ready [COPIES];
  rest_code_t copy_rest       [COPIES];
  logic       aw_drop;
  logic       w_drop;
  logic       ar_drop;
  logic       cop_handshake;
  logic       cop_shown;

  hwd_chan_port #(
      .COPIES(COPIES)
  ) u_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_core_rst_n   (core0_rst_n),
      .i_lock         (lock),
      .i_skew         (skew),
      .i_aw_valid     (port_view.axi.aw_valid),
      .i_aw_page      (region_aw_page),
      .i_w_valid      (port_view.axi.w_valid),
      .i_w_last       (port_view.axi.w.last),
      .i_b_ready      (port_view.axi.b_ready),
      .i_ar_valid     (port_view.axi.ar_valid),
      .i_ar_page      (region_ar_page),
      .i_r_ready      (port_view.axi.r_ready),
      .i_tcm          (port_view.tcm),
      .i_save_valid   (port_view.save.valid),
      .i_rest_ready   (port_view.rest_ready),
      .o_rsp          (copy_rsp),
      .o_aw_ni        (port_aw_ni),
      .o_ar_ni        (port_ar_ni),
      .i_quiesce      (i_quiesce),
      .i_halt_req     (i_halt_req),
      .o_quiet        (o_quiet),
      .i_cop_handshake(cop_handshake),
      .i_cop_shown    (cop_shown),
      .i_aw_credit    (i_aw_credit),
      .i_w_credit     (i_w_credit),
      .i_ar_credit    (i_ar_credit),
      .i_aw_drop      (aw_drop),
      .i_w_drop       (w_drop),
      .i_ar_drop      (ar_drop),
      .i_aw_hold      (i_aw_hold),
      .i_b_valid      (i_b_valid),
      .i_b            (i_b),
      .o_b_ready      (o_b_ready),
      .i_r_valid      (i_r_valid),
      .i_r            (i_r),
      .o_r_ready      (o_r_ready),
      .i_region_base  (i_region_base),
      .i_region_limit (i_region_limit),
      .i_region_en    (i_region_en),
      .o_ni_pending   (o_ni_pending),
      .i_ni_allow     (i_ni_allow),
      .i_fence_open   (i_fence_open),
      .o_tcm_req      (o_tcm_req[0]),
      .i_tcm_ready    (i_tcm_ready[0]),
      .o_tcm_ready    (copy_tcm_ready),
      .i_save_enable  (i_save_enable),
      .o_save_ready   (copy_save_ready),
      .i_rest         (i_rest),
      .o_rest_ready   (o_rest_ready),
      .o_rest         (copy_rest)
  );

  assign port_rsp        = copy_rsp[0];
  assign port_tcm_ready  = copy_tcm_ready[0];
  assign port_save_ready = copy_save_ready[0];
  assign port_rest       = copy_rest[0];

  // ==========================================================================
  // Core inputs
  // ==========================================================================
  core_in_t core0_line;
  core_in_t core0_in;
  core_in_t core1_delayed;
  core_in_t core1_in;
  logic     core1_tcm_allow;
  logic     flag_clear      [NUM_CORES];

  // Every ready and valid toward the cores is low in block reset, including
  // the first reset cycle, before the presentation registers have cleared.
  // In lock mode the requests come from the lock-entry source, whose program
  // continues, and whose taken flags both cores restore.
  always_comb begin
    core0_line            = '0;
    core0_line.axi        = i_split ? i_split_rsp[0] : port_rsp;
    core0_line.tcm_ready  = port_tcm_ready;
    core0_line.tcm_code   = i_tcm_code[0];
    core0_line.irq        = line_irq;
    core0_line.dbg_req    = line_dbg_req;
    core0_line.irq_hold   = i_irq_holdoff & !i_split;
    core0_line.halt_req   = i_halt_req;
    core0_line.resume     = i_resume;
    core0_line.rst_n      = core0_rst_n;
    core0_line.save_req   = i_save_req & !save_core1;
    core0_line.save_ready = port_save_ready & !save_core1;
    core0_line.rest       = port_rest;
    core0_line.quiesce    = i_quiesce;
    if (!i_rst_n) begin
      core0_line = '0;
    end
  end

  // Exit flag clear for the core that is not the lock source. It is applied
  // after the skew line, because core 1 keeps its flags when core 0 clears.
  assign flag_clear[0] = i_rst_n & i_flag_clear & i_save_src;
  assign flag_clear[1] = i_rst_n & i_flag_clear & !i_save_src;

  always_comb begin
    core0_in = core0_line;
    if (flag_clear[0]) begin
      core0_in.irq      = '0;
      core0_in.dbg_req  = 1'b0;
      core0_in.irq_hold = 1'b1;
    end
  end

  // Lock mode skew line to core 1
  hwd_chan_skew #(
      .WIDTH(CORE_IN_W)
  ) u_in_skew (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_skew (skew),
      .i_data (core0_line),
      .o_data (core1_delayed)
  );

  // In split mode core 1 has its own system port and TCM port. It sends its
  // save stream when it is the lock-entry source, and the restore stream
  // reaches it only in lock mode.
  assign core1_tcm_allow = i_rst_n & i_core_rst_n & !i_quiesce & !core_hold[1] &
      !(i_core_out[1].tcm.we & !i_fence_open);

  always_comb begin
    core1_in = core1_delayed;
    if (i_split) begin
      core1_in            = '0;
      core1_in.axi        = i_split_rsp[1];
      core1_in.tcm_ready  = i_tcm_ready[1] & core1_tcm_allow;
      core1_in.tcm_code   = i_tcm_code[1];
      core1_in.irq        = i_soc_irq[1];
      core1_in.dbg_req    = i_soc_dbg_req[1];
      core1_in.irq_hold   = 1'b0;
      core1_in.halt_req   = i_halt_req;
      core1_in.resume     = i_resume;
      core1_in.rst_n      = core0_rst_n;
      core1_in.save_req   = i_save_req & save_core1;
      core1_in.save_ready = port_save_ready & save_core1;
      core1_in.quiesce    = i_quiesce;
    end
    if (flag_clear[1]) begin
      core1_in.irq      = '0;
      core1_in.dbg_req  = 1'b0;
      core1_in.irq_hold = 1'b1;
    end
    if (!i_rst_n) begin
      core1_in = '0;
    end
  end

  always_comb begin
    o_tcm_req[1] = '0;
    if (i_split) begin
      o_tcm_req[1]     = i_core_out[1].tcm;
      o_tcm_req[1].req = i_core_out[1].tcm.req & core1_tcm_allow;
    end
  end

  // ==========================================================================
  // TCM read decode
  // ==========================================================================
  core_in_t                  core_in      [CORES];
  logic     [TCM_DATA_W-1:0] tcm_rdata    [CORES];
  logic                      tcm_err      [CORES];
  logic                      tcm_err_any;
  logic                      tcm_vote_err;
  logic                      tcm_err_r;

  // With three cores every core has its own lock-mode line, built from its
  // own copy of the port's presentation registers and ready gates and from
  // the shared sequencer and request lines, so a fault after the last shared
  // register reaches one core only. Core 2 is held in reset with halt
  // requested in split mode, and nothing valid or ready reaches it.
  if (CORES == 3) begin : g_core_lines
    core_in_t lock_line [CORES];
    logic     line_clear[CORES];

    assign line_clear[0] = flag_clear[0];
    assign line_clear[1] = flag_clear[1];
    assign line_clear[2] = i_rst_n & i_flag_clear;

    for (genvar c = 0; c < CORES; c++) begin : g_line
      rest_code_t rest;

      // Core 0 reads the port's own restore net, which the testbench forces
      assign rest = (c == 0) ? port_rest : copy_rest[c];

      always_comb begin
        lock_line[c]            = '0;
        lock_line[c].axi        = copy_rsp[c];
        lock_line[c].tcm_ready  = copy_tcm_ready[c];
        lock_line[c].tcm_code   = i_tcm_code[0];
        lock_line[c].irq        = line_irq;
        lock_line[c].dbg_req    = line_dbg_req;
        lock_line[c].irq_hold   = i_irq_holdoff;
        lock_line[c].halt_req   = i_halt_req;
        lock_line[c].resume     = i_resume;
        lock_line[c].rst_n      = i_rst_n & i_core_rst_n;
        lock_line[c].save_req   = i_save_req;
        lock_line[c].save_ready = copy_save_ready[c];
        lock_line[c].rest       = rest;
        lock_line[c].quiesce    = i_quiesce;
        if (c == 2 && i_split) begin
          lock_line[c]          = '0;
          lock_line[c].halt_req = 1'b1;
        end
        if (line_clear[c]) begin
          lock_line[c].irq      = '0;
          lock_line[c].dbg_req  = 1'b0;
          lock_line[c].irq_hold = 1'b1;
        end
        if (!i_rst_n) begin
          lock_line[c] = '0;
        end
      end
    end

    // A retired core is held in reset with halt requested in both modes,
    // and is given no valid or ready.
    core_in_t run_line  [CORES];
    core_in_t held_line;

    always_comb begin
      held_line          = '0;
      held_line.halt_req = i_rst_n;
    end

    assign run_line[0] = i_split ? core0_in : lock_line[0];
    assign run_line[1] = i_split ? core1_in : lock_line[1];
    assign run_line[2] = lock_line[2];

    for (genvar c = 0; c < CORES; c++) begin : g_held
      assign core_in[c] = i_core_hold[c] ? held_line : run_line[c];
    end
  end else begin : g_pair_lines
    assign core_in[0] = core0_in;
    assign core_in[1] = core1_in;
  end

  for (genvar c = 0; c < CORES; c++) begin : g_tcm
    hwd_chan_tcm u_tcm (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_accept(i_core_out[c].tcm.req & core_in[c].tcm_ready & !i_core_out[c].tcm.we),
        .i_addr  (i_core_out[c].tcm.addr),
        .i_code  (core_in[c].tcm_code),
        .o_rdata (tcm_rdata[c]),
        .o_err   (tcm_err[c])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tcm_err_r <= 1'b0;
    end else begin
      tcm_err_r <= tcm_err_any;
    end
  end

  assign o_src_tcm_rd = '{t: ~tcm_err_r, f: 1'b0};

  // An uncorrectable word seen by one core alone is that core's minority.
  // A read is compared with the registered second majority in its data
  // cycle, and one that differs is returned to every core with the error
  // flag, so no core takes data of an address that only one majority named.
  // The TCM controller makes the same compare for source 23.
  if (CORES == 3) begin : g_tcm_err_vote
    logic                  read_accept;
    logic                  read_accept_r;
    logic [TCM_ADDR_W-1:0] read_addr_r;
    logic                  second_req;
    logic                  second_we;
    logic [TCM_ADDR_W-1:0] second_addr;

    assign read_accept = lock & port_view.tcm.req & port_tcm_ready & !port_view.tcm.we;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_accept_r <= 1'b0;
      end else begin
        read_accept_r <= read_accept;
      end
    end

    always_ff @(posedge i_clk) begin
      if (read_accept) begin
        read_addr_r <= port_view.tcm.addr;
      end
    end

    assign second_req = g_tcm_vote.tcm_second_r.req;
    assign second_we = g_tcm_vote.tcm_second_r.we;
    assign second_addr = g_tcm_vote.tcm_second_r.addr;
    assign tcm_vote_err = read_accept_r & !(second_req & !second_we & second_addr == read_addr_r);
    assign tcm_err_any = (tcm_err[0] & tcm_err[1]) | (tcm_err[0] & tcm_err[2]) |
        (tcm_err[1] & tcm_err[2]);
  end else begin : g_tcm_err_pair
    assign tcm_vote_err = 1'b0;
    assign tcm_err_any  = tcm_err[0] | tcm_err[1];
  end

  // ==========================================================================
  // Restore decode
  // ==========================================================================
  stream_t rest_word [CORES];
  logic    rest_ce   [CORES];
  logic    rest_ue   [CORES];
  logic    rest_ce_any;
  logic    rest_ue_any;
  logic    rest_ce_r;
  logic    rest_ue_r;

  for (genvar c = 0; c < CORES; c++) begin : g_rest
    hwd_chan_rest u_rest (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_rest (core_in[c].rest),
        .i_ready(i_core_out[c].rest_ready),
        .o_rest (rest_word[c]),
        .o_ce   (rest_ce[c]),
        .o_ue   (rest_ue[c])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rest_ce_r <= 1'b0;
      rest_ue_r <= 1'b0;
    end else begin
      rest_ce_r <= rest_ce_any;
      rest_ue_r <= rest_ue_any;
    end
  end

  always_comb begin
    rest_ce_any = 1'b0;
    rest_ue_any = 1'b0;
    for (int c = 0; c < CORES; c++) begin
      rest_ce_any |= rest_ce[c];
      rest_ue_any |= rest_ue[c];
    end
  end

  assign o_src_rest_ce = '{t: ~rest_ce_r, f: 1'b0};
  assign o_src_rest_ue = '{t: ~rest_ue_r, f: 1'b0};

  // ==========================================================================
  // Core outputs
  // ==========================================================================
  for (genvar c = 0; c < CORES; c++) begin : g_core
    assign o_core_rsp[c] = core_in[c].axi;
    assign o_core_tcm[c] = '{
            ready: core_in[c].tcm_ready,
            rdata: tcm_rdata[c],
            err: tcm_err[c] | tcm_vote_err
        };
    assign o_core_irq[c] = core_in[c].irq;
    assign o_core_dbg_req[c] = core_in[c].dbg_req;
    assign o_core_irq_hold[c] = core_in[c].irq_hold;
    assign o_core_halt_req[c] = core_in[c].halt_req;
    assign o_core_resume[c] = core_in[c].resume;
    assign o_core_rst_n[c] = core_in[c].rst_n & !core_hold[c];
    assign o_core_save_req[c] = core_in[c].save_req;
    assign o_core_save_ready[c] = core_in[c].save_ready;
    assign o_core_rest[c] = rest_word[c];
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_split_port
    assign o_split_req[c] = i_split && !core_hold[c] ? i_core_out[c].axi : '0;
  end

  // ==========================================================================
  // Coprocessor ports
  // ==========================================================================
  // Every core has buffers of its own, driven from the conditions that the
  // core sees. In lock mode core 1's buffers therefore repeat core 0's cycles
  // S cycles later, and its ready and results come from its own coprocessor.
  logic cop_core_handshake[CORES];

  for (genvar c = 0; c < CORES; c++) begin : g_cop
    hwd_chan_cop u_cop (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_core_rst_n(o_core_rst_n[c]),
        .i_halt_req  (core_in[c].halt_req),
        .i_quiesce   (core_in[c].quiesce),
        .i_core      (i_core_out[c].cop),
        .o_core      (o_core_cop[c]),
        .o_cop       (o_cop[c]),
        .i_cop       (i_cop[c])
    );

    assign cop_core_handshake[c] = (i_core_out[c].cop.valid & o_core_cop[c].ready) |
        (o_core_cop[c].rvalid & i_core_out[c].cop.rready);
  end

  // Core 1 repeats core 0's handshakes S cycles later, which the quiet count
  // already allows for. With three cores any core restarts the count.
  if (CORES == 3) begin : g_cop_quiet_any
    assign cop_handshake = cop_core_handshake[0] | cop_core_handshake[1] | cop_core_handshake[2];
    assign cop_shown     = o_core_cop[0].rvalid | o_core_cop[1].rvalid | o_core_cop[2].rvalid;
  end else begin : g_cop_quiet_core0
    assign cop_handshake = cop_core_handshake[0];
    assign cop_shown     = o_core_cop[0].rvalid;
  end

  // ==========================================================================
  // Output staging
  // ==========================================================================
  core_given_t given             [CORES];
  core_out_t   staged_core;
  core_given_t staged_core_given;

  for (genvar c = 0; c < CORES; c++) begin : g_given
    assign given[c] = '{
            cop: o_core_cop[c],
            aw_ready: core_in[c].axi.aw_ready,
            w_ready: core_in[c].axi.w_ready,
            b_valid: core_in[c].axi.b_valid,
            ar_ready: core_in[c].axi.ar_ready,
            r_valid: core_in[c].axi.r_valid,
            tcm_ready: core_in[c].tcm_ready,
            save_ready: core_in[c].save_ready,
            rest_valid: core_in[c].rest.valid
        };
  end

  // A lock entry from core 1 takes its save stream into core 0's place, so it
  // reaches the checkpoint engine through the normal forward pipeline.
  always_comb begin
    staged_core       = i_core_out[0];
    staged_core_given = given[0];
    if (save_core1) begin
      staged_core.save             = i_core_out[1].save;
      staged_core_given.save_ready = given[1].save_ready;
    end
  end

  hwd_chan_skew #(
      .WIDTH(CMP_W)
  ) u_out_skew (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_skew (skew),
      .i_data ({staged_core, staged_core_given}),
      .o_data (o_cmp_a)
  );

  // Split mode presents equal vectors, so the comparators stay quiet
  assign o_cmp_b = i_split ? o_cmp_a : {i_core_out[1], given[1]};

  // ==========================================================================
  // Forward pipeline
  // ==========================================================================
  // Only the forwarded channels are read back from the staged vectors. The
  // rest goes to the comparators alone.
  /* verilator lint_off UNUSEDSIGNAL */
  core_out_t              staged_out;
  core_given_t            staged_given;
  core_out_t              copy_out;
  core_given_t            copy_given;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NI_W-1:0] staged_ni;
  logic                   halted;

  // With three cores the system first majority replaces core 0's staged
  // vector and the second majority replaces core 1's copy.
  if (CORES == 3) begin : g_sys_vote
    (* keep *)
    logic [CMP_W-1:0] sys_first;
    /* verilator lint_off UNUSEDSIGNAL */
    (* keep *)
    logic [CMP_W-1:0] sys_second;
    /* verilator lint_on UNUSEDSIGNAL */

    assign o_cmp_c = i_split ? o_cmp_a : {i_core_out[2], given[2]};

    hwd_chan_vote #(
        .WIDTH(CMP_W)
    ) u_sys_first (
        .i_a(o_cmp_a),
        .i_b(o_cmp_b),
        .i_c(o_cmp_c),
        .o_z(sys_first)
    );

    hwd_chan_vote #(
        .WIDTH(CMP_W)
    ) u_sys_second (
        .i_a(o_cmp_a),
        .i_b(o_cmp_b),
        .i_c(o_cmp_c),
        .o_z(sys_second)
    );

    assign {staged_out, staged_given} = sys_first;
    assign {copy_out, copy_given} = sys_second;
  end else begin : g_sys_pair
    assign o_cmp_c = '0;
    assign {staged_out, staged_given} = o_cmp_a;
    assign {copy_out, copy_given} = o_cmp_b;
  end

  hwd_chan_skew #(
      .WIDTH(NI_W)
  ) u_ni_skew (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_skew (skew),
      .i_data ({port_aw_ni, port_ar_ni}),
      .o_data (staged_ni)
  );

  // A masked core's halted status is left out, and in split mode a retired
  // core's, which is held in reset and never reports halted.
  if (CORES == 3) begin : g_halted_vote
    logic halted_lock;
    logic halted_split;

    always_comb begin
      halted_lock = 1'b1;
      for (int c = 0; c < CORES; c++) begin
        halted_lock &= i_core_out[c].halted | i_mask[c];
      end
    end

    assign halted_split = (i_core_out[0].halted | i_core_hold[0]) &
        (i_core_out[1].halted | i_core_hold[1]);
    assign halted = i_split ? halted_split : halted_lock;
  end else begin : g_halted_pair
    assign halted = i_split ? i_core_out[0].halted & i_core_out[1].halted : staged_out.halted;
  end

  // During a lock entry the check copy of the save word comes from a select
  // of its own, so the two check-bit sets are formed from two registers.
  /* verilator lint_off UNUSEDSIGNAL */
  stream_t        entry_save;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [63:0] check_data;
  logic           check_last;

  assign entry_save = i_save_src ? i_core_out[1].save : i_core_out[0].save;
  assign check_data = i_split ? entry_save.data : copy_out.save.data;
  assign check_last = i_split ? entry_save.last : copy_out.save.last;

  fwd_ctrl_t staged_ctrl;
  fwd_ctrl_t copy_ctrl;

  assign staged_ctrl = '{
          aw_valid: staged_out.axi.aw_valid,
          aw_ready: staged_given.aw_ready,
          w_valid: staged_out.axi.w_valid,
          w_ready: staged_given.w_ready,
          w_last: staged_out.axi.w.last,
          ar_valid: staged_out.axi.ar_valid,
          ar_ready: staged_given.ar_ready,
          save_valid: staged_out.save.valid,
          save_ready: staged_given.save_ready
      };

  assign copy_ctrl = '{
          aw_valid: copy_out.axi.aw_valid,
          aw_ready: copy_given.aw_ready,
          w_valid: copy_out.axi.w_valid,
          w_ready: copy_given.w_ready,
          w_last: copy_out.axi.w.last,
          ar_valid: copy_out.axi.ar_valid,
          ar_ready: copy_given.ar_ready,
          save_valid: copy_out.save.valid,
          save_ready: copy_given.save_ready
      };

  hwd_chan_stage #(
      .CORES(CORES)
  ) u_stage (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_aw_fire       (lock & staged_out.axi.aw_valid & staged_given.aw_ready),
      .i_aw            (staged_out.axi.aw),
      .i_aw_copy       (copy_out.axi.aw),
      .i_aw_ni         (staged_ni[1]),
      .i_w_fire        (lock & staged_out.axi.w_valid & staged_given.w_ready),
      .i_w             (staged_out.axi.w),
      .i_w_copy        (copy_out.axi.w.data),
      .i_strb_copy     (copy_out.axi.w.strb),
      .i_ar_fire       (lock & staged_out.axi.ar_valid & staged_given.ar_ready),
      .i_ar            (staged_out.axi.ar),
      .i_ar_copy       (copy_out.axi.ar),
      .i_ar_ni         (staged_ni[0]),
      .i_save_fire     (staged_out.save.valid & staged_given.save_ready),
      .i_save_data     (staged_out.save.data),
      .i_save_last     (staged_out.save.last),
      .i_save_copy     (check_data),
      .i_save_last_copy(check_last),
      .i_halted        (halted),
      .i_ctrl          (staged_ctrl),
      .i_ctrl_copy     (copy_ctrl),
      .i_admit         (i_admit),
      .i_fence_open    (i_fence_open),
      .o_aw_valid      (o_fwd_aw_valid),
      .o_aw            (o_fwd_aw),
      .o_w_valid       (o_fwd_w_valid),
      .o_w             (o_fwd_w),
      .o_ar_valid      (o_fwd_ar_valid),
      .o_ar            (o_fwd_ar),
      .o_save_valid    (o_save_valid),
      .o_save          (o_save),
      .o_aw_drop       (aw_drop),
      .o_w_drop        (w_drop),
      .o_ar_drop       (ar_drop),
      .o_halted        (o_halted),
      .o_ctrl_differ   (o_fwd_differ)
  );

  // ==========================================================================
  // Outstanding transactions
  // ==========================================================================
  // In split mode each core has its own transactions, and both must be idle
  // before a mode change. Core 1's count is held at zero in lock mode, where
  // it only mirrors core 0 and a fault injected into core 1 would upset it.
  logic idle            [NUM_CORES];
  logic count_enable    [NUM_CORES];
  logic ar_handshake    [NUM_CORES];
  logic r_last_handshake[NUM_CORES];
  logic aw_handshake    [NUM_CORES];
  logic b_handshake     [NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_handshake
    assign ar_handshake[c] = i_core_out[c].axi.ar_valid & core_in[c].axi.ar_ready;
    assign r_last_handshake[c] = core_in[c].axi.r_valid & core_in[c].axi.r.last &
        i_core_out[c].axi.r_ready;
    assign aw_handshake[c] = i_core_out[c].axi.aw_valid & core_in[c].axi.aw_ready;
    assign b_handshake[c] = core_in[c].axi.b_valid & i_core_out[c].axi.b_ready;
  end

  assign count_enable[1] = core_in[1].rst_n & i_split;

  // With three cores the lock-mode count follows the voted handshakes, which
  // the commit buffer and the capture see, so that one core's differing
  // handshake or a retired core 0 does not move it. The last flag is the
  // majority of the port's three R presentation copies.
  logic count_ar;
  logic count_r_last;
  logic count_aw;
  logic count_b;

  if (CORES == 3) begin : g_count_vote
    logic r_last_vote;

    assign r_last_vote = (copy_rsp[0].r.last & copy_rsp[1].r.last) |
        (copy_rsp[0].r.last & copy_rsp[2].r.last) | (copy_rsp[1].r.last & copy_rsp[2].r.last);

    assign count_enable[0] = i_split ? core_in[0].rst_n : i_rst_n & i_core_rst_n;
    assign count_ar = i_split ? ar_handshake[0] : staged_out.axi.ar_valid & staged_given.ar_ready;
    assign count_r_last = i_split ? r_last_handshake[0] :
        staged_given.r_valid & r_last_vote & staged_out.axi.r_ready;
    assign count_aw = i_split ? aw_handshake[0] : staged_out.axi.aw_valid & staged_given.aw_ready;
    assign count_b = i_split ? b_handshake[0] : staged_given.b_valid & staged_out.axi.b_ready;
  end else begin : g_count_core0
    assign count_enable[0] = core_in[0].rst_n;
    assign count_ar        = ar_handshake[0];
    assign count_r_last    = r_last_handshake[0];
    assign count_aw        = aw_handshake[0];
    assign count_b         = b_handshake[0];
  end

  hwd_chan_outstanding u_outstanding_core0 (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_count_en        (count_enable[0]),
      .i_ar_handshake    (count_ar),
      .i_r_last_handshake(count_r_last),
      .i_aw_handshake    (count_aw),
      .i_b_handshake     (count_b),
      .o_idle            (idle[0])
  );

  hwd_chan_outstanding u_outstanding_core1 (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_count_en        (count_enable[1]),
      .i_ar_handshake    (ar_handshake[1]),
      .i_r_last_handshake(r_last_handshake[1]),
      .i_aw_handshake    (aw_handshake[1]),
      .i_b_handshake     (b_handshake[1]),
      .o_idle            (idle[1])
  );

  assign o_idle = idle[0] & (lock | idle[1]);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_core1_off_tcm_in_lock :
  assert property (lock |-> !o_tcm_req[1].req);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_split_idle
    a_split_port_idle_in_lock :
    assert property (
        lock |-> !(o_split_req[c].aw_valid || o_split_req[c].w_valid || o_split_req[c].ar_valid));
  end

  a_split_no_compare :
  assert property (i_split |-> o_cmp_a === o_cmp_b);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_reset_ready
    a_ready_low_in_reset :
    assert property (
        !i_rst_n |-> !(o_core_rsp[c].aw_ready || o_core_rsp[c].w_ready ||
                       o_core_rsp[c].ar_ready || o_core_tcm[c].ready));
  end

  a_skew_held_in_run :
  assert property (disable iff (!i_rst_n) lock && o_core_rst_n[1] |=> $stable(i_skew));

  a_cores_in_reset_with_block :
  assert property (!i_rst_n |-> !o_core_rst_n[0] && !o_core_rst_n[1]);

  // A retired core 0 is given the held line, whose requests and hold-off
  // are low
  a_core0_requests_unmasked :
  assert property (i_rst_n && !flag_clear[0] && !core_hold[0] && !(lock && i_irq_holdoff) |->
      o_core_irq[0] == i_soc_irq[line_src] && o_core_dbg_req[0] == i_soc_dbg_req[line_src]);

  a_core0_requests_held :
  assert property (i_rst_n && !flag_clear[0] && !core_hold[0] && lock && i_irq_holdoff |->
      o_core_irq[0] == (i_soc_irq[line_src] & ~hide_irq) &&
      o_core_dbg_req[0] == (i_soc_dbg_req[line_src] & !hide_dbg));

  a_core0_hold :
  assert property (i_rst_n && !flag_clear[0] && !core_hold[0] |-> o_core_irq_hold[0] == (i_irq_holdoff && !i_split));

  // A retired core keeps the held line, whose hold is low
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_flag_clear
    a_flag_clear_lines :
    assert property (i_rst_n && flag_clear[c] && !core_hold[c] |->
        o_core_irq[c] == '0 && !o_core_dbg_req[c] && o_core_irq_hold[c]);
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_rest_lines
    a_rest_handshake_kept :
    assert property (o_core_rest[c].valid == core_in[c].rest.valid &&
                     o_core_rest[c].last == core_in[c].rest.last);
  end

  if (CORES == 3) begin : g_vote_checks
    logic     [CMP_W-1:0] vote_model;
    tcm_req_t             tcm_vote_model;

    assign vote_model = (o_cmp_a & o_cmp_b) | (o_cmp_a & o_cmp_c) | (o_cmp_b & o_cmp_c);
    assign tcm_vote_model = (i_core_out[0].tcm & i_core_out[1].tcm) |
        (i_core_out[0].tcm & i_core_out[2].tcm) | (i_core_out[1].tcm & i_core_out[2].tcm);

    a_forward_is_majority :
    assert property ({staged_out, staged_given} == vote_model &&
                     copy_out == core_out_t'(vote_model[CMP_W-1:CORE_GIVEN_W]));

    a_tcm_request_is_majority :
    assert property (lock |-> port_view.tcm == tcm_vote_model);

    a_tcm_copy_registered :
    assert property (disable iff (!i_rst_n) $past(i_rst_n) |-> o_tcm_copy == $past(tcm_vote_model));

    for (genvar c = 0; c < CORES; c++) begin : g_retired
      a_retired_core_in_reset :
      assert property (i_core_hold[c] |-> !o_core_rst_n[c]);

      a_retired_core_lines_low :
      assert property (i_core_hold[c] |-> o_core_irq[c] == '0 && !o_core_dbg_req[c] &&
                       !o_core_irq_hold[c]);

      a_retired_core_no_valid :
      assert property (i_core_hold[c] |-> !o_core_rest[c].valid && !o_core_rsp[c].b_valid &&
                       !o_core_rsp[c].r_valid && !o_core_tcm[c].ready);
    end

    for (genvar c = 0; c < NUM_CORES; c++) begin : g_retired_split
      a_retired_port_idle :
      assert property (i_split && i_core_hold[c] |->
                       !(o_split_req[c].aw_valid || o_split_req[c].w_valid ||
                         o_split_req[c].ar_valid || o_tcm_req[c].req));
    end

    a_core2_held_in_split :
    assert property (i_rst_n && i_split |-> !o_core_rst_n[2] && o_core_halt_req[2]);

    a_core2_same_inputs :
    assert property (lock && !i_core_hold[0] && !i_core_hold[2] |->
                     o_core_rsp[2] == o_core_rsp[0] && o_core_tcm[2].ready == o_core_tcm[0].ready);
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_save_source
    a_save_source_only :
    assert property (i_split && c != int'(i_save_src) |-> !o_core_save_ready[c] && !o_core_save_req[c]);
  end
`endif

endmodule

// ============================================================================
// hwd_regs_apb.sv  APB decode, access checks, read-back and pulses
// ============================================================================

module hwd_regs_apb
  import hwd_pkg::*;
  import hwd_regs_pkg::*;
#(
    parameter int CORES = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_apb_rst_n,

    // APB4 subordinate
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    // PPROT is accepted but does not restrict any access. Only the protocol
    // assertions read it.
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // Stored configuration and its writes
    input  safe_cfg_t i_cfg,
    output safe_cfg_t o_write_mask,
    output safe_cfg_t o_write_data,

    // Unstored fields and pulses
    output logic               o_split_req,
    output logic               o_lock_src,
    output logic               o_lock_cfg,
    output logic               o_lock_fcu,
    output logic               o_sw_close,
    output logic               o_selftest_req,
    output logic               o_wdt_kick,
    output logic               o_wdt_bad_kick,
    output logic [NUM_SRC-1:0] o_status_clear,

    // Status
    input logic                      i_mode,
    input logic                      i_failstop,
    input logic                      i_fence_open,
    input logic                      i_active_ckpt,
    input logic [   SEQ_STATE_W-1:0] i_seq_state,
    input logic [ FAULT_LIMIT_W-1:0] i_fault_count,
    input logic [   STATE_CNT_W-1:0] i_ckpt_words,
    input logic [       NUM_SRC-1:0] i_fcu_status,
    input logic                      i_first_valid,
    input logic [         SRC_W-1:0] i_first_src,
    input logic [     COUNTER_W-1:0] i_epoch_count,
    input logic [     COUNTER_W-1:0] i_stall_cycles,
    input logic [     COUNTER_W-1:0] i_close_count   [NUM_CLOSE_CAUSE],
    input logic [     COUNTER_W-1:0] i_selftest_count,
    input logic [     COUNTER_W-1:0] i_recovery_count,
    input logic [CLKMON_COUNT_W-1:0] i_clkmon_count,
    input logic                      i_ref_in_reset,
    input logic                      i_ref_known,

    // Core configuration, read only with three cores
    // The 2-core build reads none of these
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  MAX_CORES-1:0] i_core_mask,
    input logic [  MAX_CORES-1:0] i_core_retired,
    input logic [FWD_COUNT_W-1:0] i_fwd_count   [MAX_CORES],
    input logic [  COUNTER_W-1:0] i_resync_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int WORD_W = APB_ADDR_W - 2;
  localparam logic [APB_DATA_W/8-1:0] STRB_FULL = '1;

  typedef logic [APB_DATA_W-1:0] data_t;

  typedef enum logic [1:0] {
    GUARD_NONE,
    GUARD_CFG,
    GUARD_FCU
  } guard_e;

  typedef logic [WORD_W-4:0] block_t;

  localparam logic [1:0] CORES_VALUE = 2'(CORES);

  function automatic block_t block_of(reg_addr_t addr);
    return block_t'(addr >> 5);
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  logic            split_req_r;
  logic            split_req_nxt;
  logic            lock_src_r;
  logic            lock_src_nxt;
  logic            lock_cfg_r;
  logic            lock_cfg_nxt;
  logic            lock_fcu_r;
  logic            lock_fcu_nxt;

  // --------------------------------------------------------------------------
  // Address decode and read data
  // --------------------------------------------------------------------------
  reg_addr_t       aligned;
  block_t          block;
  logic      [2:0] index;
  logic            mapped;
  logic            read_only;
  guard_e          guard;
  data_t           read_value;
  data_t           core_status;
  data_t           resync_count;
  logic            skew_writable;

  // Core configuration
  // With two cores the status inputs are left unread and both registers read
  // 0. With three the skew is fixed at 0, so a SKEW write is taken and
  // dropped.
  if (CORES == MAX_CORES) begin : g_core_status
    always_comb begin
      core_status = '0;
      core_status[CORE_STATUS_MASK+:MAX_CORES] = i_core_mask;
      core_status[CORE_STATUS_RETIRED+:MAX_CORES] = i_core_retired;
      for (int core = 0; core < MAX_CORES; core++) begin
        core_status[CORE_STATUS_COUNT+core*CORE_STATUS_STRIDE+:FWD_COUNT_W] = i_fwd_count[core];
      end
    end
    assign resync_count  = i_resync_count;
    assign skew_writable = 1'b0;
  end else begin : g_no_core_status
    assign core_status   = '0;
    assign resync_count  = '0;
    assign skew_writable = 1'b1;
  end

  assign aligned = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign block   = i_paddr[APB_ADDR_W-1:5];
  assign index   = i_paddr[4:2];

  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b0;
    guard      = GUARD_NONE;
    read_value = '0;

    // Arrays of eight registers
    if (block == block_of(ADDR_REGION_BASE)) begin
      guard                    = GUARD_CFG;
      read_value[REGION_W-1:0] = i_cfg.region_base[index];
    end else if (block == block_of(ADDR_REGION_LIMIT)) begin
      guard                    = GUARD_CFG;
      read_value[REGION_W-1:0] = i_cfg.region_limit[index];
    end else if (block == block_of(ADDR_FCU_REACT)) begin
      guard = GUARD_FCU;
      for (int slot = 0; slot < REACT_PER_REG; slot++) begin
        read_value[slot*REACT_SLOT_W+:REACT_W] = i_cfg.react[{index, 3'(slot)}];
      end
    end else begin
      case (aligned)
        ADDR_ID: begin
          read_only  = 1'b1;
          read_value = ID_VALUE;
        end
        ADDR_VERSION: begin
          read_only  = 1'b1;
          read_value = VERSION_VALUE;
        end
        ADDR_CTRL: begin
          read_value[CTRL_SCRUB_EN]  = i_cfg.scrub_en;
          read_value[CTRL_SPLIT_REQ] = split_req_r;
          read_value[CTRL_LOCK_SRC]  = lock_src_r;
        end
        ADDR_STATUS: begin
          read_only         = 1'b1;
          read_value[0]     = i_mode;
          read_value[1]     = i_failstop;
          read_value[2]     = i_fence_open;
          read_value[3]     = i_active_ckpt;
          read_value[7:4]   = i_seq_state;
          read_value[10:8]  = i_fault_count;
          read_value[24:16] = i_ckpt_words;
        end
        ADDR_SKEW: begin
          guard                  = GUARD_CFG;
          read_value[SKEW_W-1:0] = i_cfg.skew;
        end
        ADDR_CONFIG: begin
          read_only       = 1'b1;
          read_value[1:0] = CORES_VALUE;
        end
        ADDR_CORE_STATUS: begin
          read_only  = 1'b1;
          read_value = core_status;
        end
        ADDR_EPOCH_TIMER: begin
          guard      = GUARD_CFG;
          read_value = i_cfg.epoch_timer;
        end
        ADDR_FAULT_POLICY: begin
          guard            = GUARD_CFG;
          read_value[2:0]  = i_cfg.fault_limit;
          read_value[15:8] = i_cfg.clear_epochs;
        end
        ADDR_CBUF_HW: begin
          guard             = GUARD_CFG;
          read_value[6:0]   = i_cfg.hw_bursts;
          read_value[25:16] = i_cfg.hw_beats;
        end
        ADDR_UNDO_HW: begin
          guard           = GUARD_CFG;
          read_value[9:0] = i_cfg.undo_hw;
        end
        ADDR_SELFTEST_PERIOD: begin
          guard            = GUARD_CFG;
          read_value[15:0] = i_cfg.selftest_period;
        end
        ADDR_LOCK: begin
          read_value[LOCK_CFG] = lock_cfg_r;
          read_value[LOCK_FCU] = lock_fcu_r;
        end
        ADDR_REGION_EN: begin
          guard                       = GUARD_CFG;
          read_value[NUM_REGIONS-1:0] = i_cfg.region_en;
        end
        ADDR_FCU_INJECT_LO: begin
          guard      = GUARD_FCU;
          read_value = i_cfg.inject[31:0];
        end
        ADDR_FCU_INJECT_HI: begin
          guard      = GUARD_FCU;
          read_value = i_cfg.inject[63:32];
        end
        ADDR_FCU_STATUS_LO: begin
          read_value = i_fcu_status[31:0];
        end
        ADDR_FCU_STATUS_HI: begin
          read_value = i_fcu_status[63:32];
        end
        ADDR_FCU_FIRST: begin
          read_only             = 1'b1;
          read_value[SRC_W-1:0] = i_first_src;
          read_value[31]        = i_first_valid;
        end
        ADDR_EPOCH_COUNT: begin
          read_only  = 1'b1;
          read_value = i_epoch_count;
        end
        ADDR_STALL_CYCLES: begin
          read_only  = 1'b1;
          read_value = i_stall_cycles;
        end
        ADDR_CLOSE_COUNT: begin
          read_only  = 1'b1;
          read_value = i_close_count[0];
        end
        ADDR_CLOSE_COUNT + 4: begin
          read_only  = 1'b1;
          read_value = i_close_count[1];
        end
        ADDR_CLOSE_COUNT + 8: begin
          read_only  = 1'b1;
          read_value = i_close_count[2];
        end
        ADDR_CLOSE_COUNT + 12: begin
          read_only  = 1'b1;
          read_value = i_close_count[3];
        end
        ADDR_CLOSE_COUNT + 16: begin
          read_only  = 1'b1;
          read_value = i_close_count[4];
        end
        ADDR_SELFTEST_COUNT: begin
          read_only  = 1'b1;
          read_value = i_selftest_count;
        end
        ADDR_RECOVERY_COUNT: begin
          read_only  = 1'b1;
          read_value = i_recovery_count;
        end
        ADDR_RESYNC_COUNT: begin
          read_only  = 1'b1;
          read_value = resync_count;
        end
        ADDR_WDT_CTRL: begin
          guard         = GUARD_CFG;
          read_value[0] = i_cfg.wdt_enable;
        end
        ADDR_WDT_WINDOW_MIN: begin
          guard                       = GUARD_CFG;
          read_value[WDT_COUNT_W-1:0] = i_cfg.wdt_min;
        end
        ADDR_WDT_WINDOW_MAX: begin
          guard                       = GUARD_CFG;
          read_value[WDT_COUNT_W-1:0] = i_cfg.wdt_max;
        end
        ADDR_WDT_KICK: begin
          read_value = '0;
        end
        ADDR_CLKMON_CTRL: begin
          guard         = GUARD_CFG;
          read_value[0] = i_cfg.clkmon_enable;
        end
        ADDR_CLKMON_WINDOW: begin
          guard                           = GUARD_CFG;
          read_value[CLKMON_WINDOW_W-1:0] = i_cfg.clkmon_window;
        end
        ADDR_CLKMON_LOW: begin
          guard                          = GUARD_CFG;
          read_value[CLKMON_COUNT_W-1:0] = i_cfg.clkmon_low;
        end
        ADDR_CLKMON_HIGH: begin
          guard                          = GUARD_CFG;
          read_value[CLKMON_COUNT_W-1:0] = i_cfg.clkmon_high;
        end
        ADDR_CLKMON_COUNT: begin
          read_only                      = 1'b1;
          read_value[CLKMON_COUNT_W-1:0] = i_clkmon_count;
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Access checks
  // --------------------------------------------------------------------------
  // Every check is made in the setup phase and registered, so the response
  // and the write in the access phase use one decision.
  logic  setup;
  logic  access;
  logic  orphan;
  logic  ref_window;
  logic  locked;
  logic  error;
  logic  pready_r;
  logic  pslverr_r;
  data_t prdata_r;
  logic  write_ok_r;
  logic  write_en;
  logic  hold;
  logic  respond;
  logic  pending_r;

  assign setup = i_psel && !i_penable;
  assign access = i_psel && i_penable;

  // An access phase whose setup phase was not seen here was cut off by a
  // core-domain reset. It is ended with PSLVERR one cycle later, so that the
  // manager is not left waiting.
  assign orphan = access && !pready_r && !pending_r;

  assign ref_window = (aligned >= ADDR_REF_FIRST) && (aligned <= ADDR_REF_LAST);

  // CTRL holds locked and open fields, so only a change of SCRUB_EN is
  // refused there.
  always_comb begin
    case (guard)
      GUARD_CFG: locked = lock_cfg_r;
      GUARD_FCU: locked = lock_fcu_r;
      GUARD_NONE: locked = 1'b0;
      default: locked = 1'b0;
    endcase
    if (aligned == ADDR_CTRL) begin
      locked = lock_cfg_r && (i_pwdata[CTRL_SCRUB_EN] != i_cfg.scrub_en);
    end
  end

  assign error = (ref_window && i_ref_in_reset) || !mapped ||
                 (i_pwrite && (read_only || locked || (i_pstrb != STRB_FULL)));

  // Reference window before the reference state is known
  // For three cycles after a core-domain reset the reference state is not yet
  // known, so an access to the window waits with PREADY low instead of ending
  // with a PSLVERR that the reference domain did not cause.
  assign hold = ref_window && !i_ref_known;
  assign respond = (setup || pending_r) && !hold;

  // These registers leave reset one cycle ahead of the rest of the block, so
  // that a setup phase in that cycle is seen and the access still takes two
  // cycles. Its checks and read data then see the reset state.
  always_ff @(posedge i_clk) begin
    if (!i_apb_rst_n) begin
      pending_r  <= 1'b0;
      pready_r   <= 1'b0;
      pslverr_r  <= 1'b0;
      write_ok_r <= 1'b0;
      prdata_r   <= '0;
    end else begin
      pending_r  <= (setup || pending_r) && hold;
      pready_r   <= respond || orphan;
      pslverr_r  <= (respond && error) || orphan;
      write_ok_r <= respond && i_pwrite && !error;
      if (respond) begin
        prdata_r <= (i_pwrite || error) ? '0 : read_value;
      end
    end
  end

  // The response is masked during reset, so no transfer completes while the
  // registers behind it are being reset.
  assign o_pready  = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r && i_rst_n;
  assign o_prdata  = prdata_r;

  assign write_en  = access && write_ok_r;

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  logic                    sw_close_nxt;
  logic                    selftest_req_nxt;
  logic                    wdt_kick_nxt;
  logic                    wdt_bad_kick_nxt;
  logic      [NUM_SRC-1:0] status_clear_nxt;
  safe_cfg_t               write_mask;
  safe_cfg_t               write_data;

  // The write decodes the address registered in the setup phase, which APB
  // holds through the access phase, so the address decode stays out of the
  // path from the access phase to the copies and their parity.
  reg_addr_t               write_addr_r;
  block_t                  write_block;
  logic      [        2:0] write_index;

  always_ff @(posedge i_clk) begin
    if (!i_apb_rst_n) begin
      write_addr_r <= '0;
    end else if (respond) begin
      write_addr_r <= aligned;
    end
  end

  assign write_block = write_addr_r[APB_ADDR_W-1:5];
  assign write_index = write_addr_r[4:2];

  always_comb begin
    write_mask       = '0;
    write_data       = '0;
    split_req_nxt    = split_req_r;
    lock_src_nxt     = lock_src_r;
    lock_cfg_nxt     = lock_cfg_r;
    lock_fcu_nxt     = lock_fcu_r;
    sw_close_nxt     = 1'b0;
    selftest_req_nxt = 1'b0;
    wdt_kick_nxt     = 1'b0;
    wdt_bad_kick_nxt = 1'b0;
    status_clear_nxt = '0;

    if (write_en) begin
      if (write_block == block_of(ADDR_REGION_BASE)) begin
        write_mask.region_base[write_index] = '1;
        write_data.region_base[write_index] = i_pwdata[REGION_W-1:0];
      end else if (write_block == block_of(ADDR_REGION_LIMIT)) begin
        write_mask.region_limit[write_index] = '1;
        write_data.region_limit[write_index] = i_pwdata[REGION_W-1:0];
      end else if (write_block == block_of(ADDR_FCU_REACT)) begin
        for (int slot = 0; slot < REACT_PER_REG; slot++) begin
          write_mask.react[{write_index, 3'(slot)}] = '1;
          write_data.react[{write_index, 3'(slot)}] = i_pwdata[slot*REACT_SLOT_W+:REACT_W];
        end
      end else begin
        case (write_addr_r)
          ADDR_CTRL: begin
            sw_close_nxt        = i_pwdata[CTRL_CLOSE_REQ];
            write_mask.scrub_en = '1;
            write_data.scrub_en = i_pwdata[CTRL_SCRUB_EN];
            split_req_nxt       = i_pwdata[CTRL_SPLIT_REQ];
            lock_src_nxt        = i_pwdata[CTRL_LOCK_SRC];
            selftest_req_nxt    = i_pwdata[CTRL_SELFTEST_REQ];
          end
          ADDR_SKEW: begin
            write_mask.skew = {SKEW_W{skew_writable}};
            write_data.skew = i_pwdata[SKEW_W-1:0];
          end
          ADDR_EPOCH_TIMER: begin
            write_mask.epoch_timer = '1;
            write_data.epoch_timer = i_pwdata;
          end
          ADDR_FAULT_POLICY: begin
            write_mask.fault_limit  = '1;
            write_data.fault_limit  = i_pwdata[2:0];
            write_mask.clear_epochs = '1;
            write_data.clear_epochs = i_pwdata[15:8];
          end
          ADDR_CBUF_HW: begin
            write_mask.hw_bursts = '1;
            write_data.hw_bursts = i_pwdata[6:0];
            write_mask.hw_beats  = '1;
            write_data.hw_beats  = i_pwdata[25:16];
          end
          ADDR_UNDO_HW: begin
            write_mask.undo_hw = '1;
            write_data.undo_hw = i_pwdata[9:0];
          end
          ADDR_SELFTEST_PERIOD: begin
            write_mask.selftest_period = '1;
            write_data.selftest_period = i_pwdata[15:0];
          end
          ADDR_LOCK: begin
            lock_cfg_nxt = lock_cfg_r || i_pwdata[LOCK_CFG];
            lock_fcu_nxt = lock_fcu_r || i_pwdata[LOCK_FCU];
          end
          ADDR_REGION_EN: begin
            write_mask.region_en = '1;
            write_data.region_en = i_pwdata[NUM_REGIONS-1:0];
          end
          ADDR_FCU_INJECT_LO: begin
            write_mask.inject[31:0] = '1;
            write_data.inject[31:0] = i_pwdata;
          end
          ADDR_FCU_INJECT_HI: begin
            write_mask.inject[63:32] = '1;
            write_data.inject[63:32] = i_pwdata;
          end
          ADDR_FCU_STATUS_LO: status_clear_nxt[31:0] = i_pwdata;
          ADDR_FCU_STATUS_HI: status_clear_nxt[63:32] = i_pwdata;
          ADDR_WDT_CTRL: begin
            write_mask.wdt_enable = '1;
            write_data.wdt_enable = i_pwdata[0];
          end
          ADDR_WDT_WINDOW_MIN: begin
            write_mask.wdt_min = '1;
            write_data.wdt_min = i_pwdata[WDT_COUNT_W-1:0];
          end
          ADDR_WDT_WINDOW_MAX: begin
            write_mask.wdt_max = '1;
            write_data.wdt_max = i_pwdata[WDT_COUNT_W-1:0];
          end
          ADDR_WDT_KICK: begin
            wdt_kick_nxt     = i_pwdata == WDT_KICK_KEY;
            wdt_bad_kick_nxt = i_pwdata != WDT_KICK_KEY;
          end
          ADDR_CLKMON_CTRL: begin
            write_mask.clkmon_enable = '1;
            write_data.clkmon_enable = i_pwdata[0];
          end
          ADDR_CLKMON_WINDOW: begin
            write_mask.clkmon_window = '1;
            write_data.clkmon_window = i_pwdata[CLKMON_WINDOW_W-1:0];
          end
          ADDR_CLKMON_LOW: begin
            write_mask.clkmon_low = '1;
            write_data.clkmon_low = i_pwdata[CLKMON_COUNT_W-1:0];
          end
          ADDR_CLKMON_HIGH: begin
            write_mask.clkmon_high = '1;
            write_data.clkmon_high = i_pwdata[CLKMON_COUNT_W-1:0];
          end
          default:            ;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic               sw_close_r;
  logic               selftest_req_r;
  logic               wdt_kick_r;
  logic               wdt_bad_kick_r;
  logic [NUM_SRC-1:0] status_clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_req_r    <= 1'b0;
      lock_src_r     <= 1'b0;
      lock_cfg_r     <= 1'b0;
      lock_fcu_r     <= 1'b0;
      sw_close_r     <= 1'b0;
      selftest_req_r <= 1'b0;
      wdt_kick_r     <= 1'b0;
      wdt_bad_kick_r <= 1'b0;
      status_clear_r <= '0;
    end else begin
      split_req_r    <= split_req_nxt;
      lock_src_r     <= lock_src_nxt;
      lock_cfg_r     <= lock_cfg_nxt;
      lock_fcu_r     <= lock_fcu_nxt;
      sw_close_r     <= sw_close_nxt;
      selftest_req_r <= selftest_req_nxt;
      wdt_kick_r     <= wdt_kick_nxt;
      wdt_bad_kick_r <= wdt_bad_kick_nxt;
      status_clear_r <= status_clear_nxt;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_write_mask   = write_mask;
  assign o_write_data   = write_data;
  assign o_split_req    = split_req_r;
  assign o_lock_src     = lock_src_r;
  assign o_lock_cfg     = lock_cfg_r;
  assign o_lock_fcu     = lock_fcu_r;
  assign o_sw_close     = sw_close_r;
  assign o_selftest_req = selftest_req_r;
  assign o_wdt_kick     = wdt_kick_r;
  assign o_wdt_bad_kick = wdt_bad_kick_r;
  assign o_status_clear = status_clear_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [APB_ADDR_W+APB_DATA_W+3:0] apb_request;
  logic [APB_ADDR_W+APB_DATA_W+3:0] apb_request_r;

  assign apb_request = {i_pprot, i_paddr, i_pwrite, i_pwdata};

  always_ff @(posedge i_clk) begin
    apb_request_r <= apb_request;
  end

  a_apb_access_follows_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable |-> apb_request == apb_request_r);

  a_apb_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup && !hold |=> o_pready);

  a_apb_ref_wait_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup && hold |-> ##[1:4] o_pready);

  a_apb_orphan_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready && !pending_r |=> o_pready && o_pslverr);

  a_apb_ready_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_apb_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  a_lock_cfg_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_cfg_r |=> lock_cfg_r);

  a_lock_fcu_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_fcu_r |=> lock_fcu_r);
`endif

endmodule

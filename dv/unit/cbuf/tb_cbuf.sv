// ============================================================================
// tb_cbuf.sv  Commit buffer unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_cbuf #(
    parameter int BURSTS = hwd_pkg::CBUF_BURSTS,
    parameter int BEATS  = hwd_pkg::CBUF_BEATS
);

  import hwd_pkg::*;

  localparam int BURST_W = $clog2(BURSTS);

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic           aw_valid;
  fwd_ax_t        aw;
  logic           w_valid;
  fwd_w_t         w;
  axi_w_t         w_beat;
  logic           ar_valid;
  fwd_ax_t        ar;
  logic           aw_credit;
  logic           w_credit;
  logic           ar_credit;
  logic           aw_hold;
  logic           b_valid;
  axi_b_t         b;
  logic           b_ready;
  logic           r_valid;
  axi_r_t         r;
  logic           r_ready;
  logic           commit;
  logic           discard;
  logic           drain;
  logic           drained;
  logic           hw_close;
  logic           release_idle;
  logic           empty;
  logic           ni_busy;
  logic     [6:0] hw_bursts;
  logic     [9:0] hw_beats;
  axi_req_t       sys_req;
  axi_rsp_t       sys_rsp;
  logic     [1:0] admit;
  logic           failstop;
  tr_t            src_ce;
  tr_t            src_ue;
  tr_t            src_port;
  tr_t            src_werr;
  tr_t            src_replay;

  hwd_cbuf #(
      .BURSTS(BURSTS),
      .BEATS (BEATS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_aw_valid    (aw_valid),
      .i_aw          (aw),
      .i_w_valid     (w_valid),
      .i_w           (w),
      .i_ar_valid    (ar_valid),
      .i_ar          (ar),
      .i_fwd_differ  (1'b0),
      .o_aw_credit   (aw_credit),
      .o_w_credit    (w_credit),
      .o_ar_credit   (ar_credit),
      .o_aw_hold     (aw_hold),
      .o_b_valid     (b_valid),
      .o_b           (b),
      .i_b_ready     (b_ready),
      .o_r_valid     (r_valid),
      .o_r           (r),
      .i_r_ready     (r_ready),
      .i_commit      (commit),
      .i_discard     (discard),
      .i_drain       (drain),
      .o_drained     (drained),
      .o_hw_close    (hw_close),
      .o_release_idle(release_idle),
      .o_empty       (empty),
      .o_ni_busy     (ni_busy),
      .o_ni_wait     (),
      .i_hw_bursts   (hw_bursts),
      .i_hw_beats    (hw_beats),
      .o_sys         (sys_req),
      .i_sys         (sys_rsp),
      .i_admit       (admit),
      .i_failstop    (failstop),
      .o_src_ce      (src_ce),
      .o_src_ue      (src_ue),
      .o_src_port    (src_port),
      .o_src_werr    (src_werr),
      .o_src_replay  (src_replay)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  string test_name;
  int    salt;
  int    errors = 0;
  int    cycle = 0;

  // Memory model knobs
  int    sys_latency = 20;
  int    sys_jitter = 10;
  int    sys_stall_pct = 20;
  bit    sys_slverr_next = 0;
  int    r_stall_pct = 0;
  int    b_stall_pct = 0;
  bit    r_interleave = 1;
  bit    ar_block = 0;
  bit    w_block = 0;

  // Fault source counts
  int    ce_count = 0;
  int    ue_count = 0;
  int    port_count = 0;
  int    werr_count = 0;
  int    replay_count = 0;
  int    ue_cycle = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (src_ce != TR_OK) ce_count++;
      if (src_ue != TR_OK) begin
        ue_count++;
        ue_cycle = cycle;
      end
      if (src_port != TR_OK) port_count++;
      if (src_werr != TR_OK) werr_count++;
      if (src_replay != TR_OK) replay_count++;
    end
  end

  function automatic void fail(string text);
    $display("FAIL %s: %s (cycle %0d)", test_name, text, cycle);
    errors++;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Bytes the core sees (held writes over memory), the image at the last
  // commit, and the system memory itself.
  byte logical  [longint];
  byte committed[longint];
  byte memory   [longint];

  function automatic byte read_byte(ref byte image[longint], input longint address);
    if (image.exists(address)) return image[address];
    return 8'(address * 7 + 3);
  endfunction

  // Beat address by the AXI formula
  function automatic longint beat_address(axi_ax_t ax, int beat);
    longint bytes = 1 << ax.size;
    longint start = ax.addr;
    longint aligned = (start / bytes) * bytes;
    longint total = bytes * (ax.len + 1);
    longint boundary = (start / total) * total;
    longint address;
    if (ax.burst == AXI_BURST_FIXED) return start;
    if (beat == 0) return start;
    address = aligned + beat * bytes;
    if (ax.burst == AXI_BURST_WRAP && address >= boundary + total) address -= total;
    return address;
  endfunction

  // Byte lanes that a beat carries
  function automatic logic [7:0] beat_lanes(axi_ax_t ax, int beat);
    longint bytes = 1 << ax.size;
    longint address = beat_address(ax, beat);
    longint aligned = (address / bytes) * bytes;
    logic [7:0] lanes = '0;
    for (longint a = address; a < aligned + bytes; a++) lanes[a%8] = 1'b1;
    return lanes;
  endfunction

  // ==========================================================================
  // Core side driver
  // ==========================================================================
  int aw_credits = CBUF_AW_CREDITS;
  int w_credits = CBUF_W_CREDITS;
  int ar_credits = CBUF_AR_CREDITS;

  typedef struct {
    axi_ax_t ax;
    logic [63:0] data[$];
    logic [7:0] strb[$];
  } write_t;

  typedef struct {
    axi_ax_t ax;
    byte expected[longint];
    int beat;
  } read_t;

  write_t         write_queue                 [$];
  read_t          reads_out                   [int] [$];
  int             writes_out                  [int];
  int             b_expect                    [int] [$];
  bit       [1:0] device_resp = AXI_RESP_OKAY;
  bit             check_b_resp = 1;
  bit             check_r_data = 1;
  bit             check_sys_aw = 1;
  int             b_count = 0;
  int             b_cycle = -1;
  int             r_beats = 0;
  axi_ax_t        released                    [$];
  int             sys_writes = 0;
  int             reads_done = 0;

  bit             aw_par_flip = 0;
  semaphore       aw_lock = new(1);
  semaphore       ar_lock = new(1);
  write_t         w_pending                   [$];
  int             w_beats_sent = 0;
  bit             w_drop = 0;
  int             w_cycles = 0;

  // Outputs are sampled only out of reset, because at the first reset edge
  // they still show the start state.
  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_credit) aw_credits++;
      if (w_credit) w_credits++;
      if (ar_credit) ar_credits++;
    end
  end

  // Device region marked non-idempotent
  localparam longint DEVICE_BASE = 'hF0000;
  localparam longint DEVICE_END = 'hF1000;

  function automatic bit is_device(longint address);
    return address >= DEVICE_BASE && address < DEVICE_END;
  endfunction

  function automatic fwd_ax_t make_fwd(axi_ax_t ax);
    fwd_ax_t f;
    f.ax  = ax;
    f.par = ^ax;
    f.ni  = is_device(longint'(ax.addr));
    return f;
  endfunction

  // Check bits as the channel forms them
  logic [7:0] enc_check;

  hwd_secded_enc #(
      .ADDR_W(AXI_STRB_W)
  ) u_tb_enc (
      .i_data (w_beat.data),
      .i_addr (w_beat.strb),
      .o_check(enc_check)
  );

  assign w = '{w: w_beat, check: enc_check};

  // Writes: the address goes first, and a separate driver sends the beats
  // one a cycle in address order.
  int w_tickets = 0;
  int w_finished = 0;

  task automatic send_write(axi_ax_t ax, logic [63:0] data[$], logic [7:0] strb[$]);
    write_t item;
    int ticket;
    item.ax   = ax;
    item.data = data;
    item.strb = strb;
    aw_lock.get();
    @(negedge clk);
    while (aw_credits == 0 || aw_hold) @(negedge clk);
    aw_credits--;
    aw_valid = 1'b1;
    aw = make_fwd(ax);
    if (aw_par_flip) aw.par = ~aw.par;
    @(negedge clk);
    aw_valid = 1'b0;
    if (!writes_out.exists(ax.id)) writes_out[ax.id] = 0;
    writes_out[ax.id]++;
    b_expect[ax.id].push_back(is_device(longint'(ax.addr)
                              ) ? int'(device_resp) : int'(AXI_RESP_OKAY));
    if (!is_device(longint'(ax.addr))) write_queue.push_back(item);
    w_pending.push_back(item);
    ticket = ++w_tickets;
    aw_lock.put();
    while (w_finished < ticket) @(negedge clk);
  endtask

  initial begin
    forever begin
      @(negedge clk);
      w_valid = 1'b0;
      if (w_pending.size() != 0) begin
        automatic write_t item = w_pending[0];
        for (int k = 0; k <= item.ax.len; k++) begin
          while (w_credits == 0 && !w_drop) begin
            w_valid = 1'b0;
            @(negedge clk);
          end
          // A fenced channel forwards nothing more of the burst.
          if (w_drop) begin
            w_valid = 1'b0;
          end else begin
            w_credits--;
            w_valid = 1'b1;
            w_beat.data = item.data[k];
            w_beat.strb = item.strb[k];
            w_beat.last = (k == item.ax.len);
            w_beats_sent++;
          end
          if (k != item.ax.len) @(negedge clk);
        end
        // The burst counts for later reads once its last beat is in.
        for (int k = 0; k <= item.ax.len; k++) begin
          automatic longint address = beat_address(item.ax, k);
          automatic longint aligned = (address / 8) * 8;
          for (int lane = 0; lane < 8; lane++) begin
            if (item.strb[k][lane]) logical[aligned+lane] = item.data[k][8*lane+:8];
          end
        end
        void'(w_pending.pop_front());
        w_finished++;
      end
    end
  end

  task automatic send_read(axi_ax_t ax);
    read_t item;
    ar_lock.get();
    @(negedge clk);
    while (ar_credits == 0) @(negedge clk);
    ar_credits--;
    item.ax   = ax;
    item.beat = 0;
    for (int k = 0; k <= ax.len; k++) begin
      longint address = beat_address(ax, k);
      logic [7:0] lanes = beat_lanes(ax, k);
      longint aligned = (address / 8) * 8;
      for (int lane = 0; lane < 8; lane++) begin
        if (lanes[lane]) item.expected[aligned+lane] = read_byte(logical, aligned + lane);
      end
    end
    reads_out[ax.id].push_back(item);
    ar_valid = 1'b1;
    ar = make_fwd(ax);
    @(negedge clk);
    ar_valid = 1'b0;
    ar_lock.put();
  endtask

  // ==========================================================================
  // Core side checks
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && b_valid && b_ready) begin
      b_count++;
      b_cycle = cycle;
      if (!writes_out.exists(b.id) || writes_out[b.id] == 0) begin
        fail($sformatf("B for ID %0d with no write", b.id));
      end else begin
        automatic int want = b_expect[b.id].pop_front();
        writes_out[b.id]--;
        if (check_b_resp && int'(b.resp) != want)
          fail($sformatf("B for ID %0d out of order: response %0d, expected %0d", b.id, b.resp, want
               ));
      end
    end
    if (rst_n && r_valid && r_ready) begin
      r_beats++;
      if (!reads_out.exists(r.id) || reads_out[r.id].size() == 0) begin
        fail($sformatf("R for ID %0d with no read", r.id));
      end else begin
        automatic read_t item = reads_out[r.id][0];
        automatic longint address = beat_address(item.ax, item.beat);
        automatic longint aligned = (address / 8) * 8;
        automatic logic [7:0] lanes = beat_lanes(item.ax, item.beat);
        for (int lane = 0; lane < 8; lane++) begin
          if (check_r_data && lanes[lane] && r.data[8*lane+:8] !== item.expected[aligned+lane]) begin
            fail($sformatf(
                 "R ID %0d addr %h beat %0d byte %h: got %h expected %h",
                 r.id,
                 item.ax.addr,
                 item.beat,
                 aligned + lane,
                 r.data[8*lane+:8],
                 item.expected[aligned+lane]
                 ));
          end
        end
        if (r.last != (item.beat == item.ax.len)) fail("R last flag");
        item.beat++;
        if (r.last) begin
          void'(reads_out[r.id].pop_front());
          reads_done++;
        end else begin
          reads_out[r.id][0] = item;
        end
      end
    end
  end

  // ==========================================================================
  // System memory model
  // ==========================================================================
  // Writes land in completion order, which differs between IDs, and reads
  // return beats of different IDs interleaved.
  typedef struct {
    axi_ax_t ax;
    logic [63:0] data[$];
    logic [7:0] strb[$];
    int due;
    bit [1:0] resp;
  } sys_write_t;

  typedef struct {
    axi_ax_t ax;
    int beat;
    int due;
  } sys_read_t;

  axi_ax_t    sys_aw_queue            [$];
  sys_write_t sys_w_collect;
  bit         sys_w_active = 0;
  sys_write_t sys_w_done              [$];
  sys_read_t  sys_reads               [$];
  int         sys_w_beats = 0;
  int         sys_w_cycles_first = -1;
  int         sys_w_cycles_last = 0;
  int         sys_r_beats_total = 0;
  int         device_writes = 0;
  int         device_reads = 0;
  bit         device_open = 1;

  initial begin
    sys_rsp = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sys_rsp <= '0;
    end else begin
      // Address and data handshakes
      if (sys_req.aw_valid && sys_rsp.aw_ready) begin
        if (is_device(longint'(sys_req.aw.addr))) begin
          device_writes++;
          if (!device_open) fail("device write sent while the slot should answer");
        end else if (released.size() == 0) begin
          fail("system write with nothing committed");
        end else begin
          automatic axi_ax_t want = released.pop_front();
          if (check_sys_aw && sys_req.aw !== want)
            fail($sformatf("system AW %p expected %p", sys_req.aw, want));
        end
        sys_aw_queue.push_back(sys_req.aw);
        sys_writes++;
      end
      if (sys_req.w_valid && sys_rsp.w_ready) begin
        if (!sys_w_active) begin
          if (sys_aw_queue.size() == 0) begin
            // AW may follow its first beat; hold the beat until it arrives.
            sys_w_collect.ax = '0;
          end else begin
            sys_w_collect.ax = sys_aw_queue.pop_front();
          end
          sys_w_collect.data = {};
          sys_w_collect.strb = {};
          sys_w_active = 1;
        end
        sys_w_collect.data.push_back(sys_req.w.data);
        sys_w_collect.strb.push_back(sys_req.w.strb);
        sys_w_beats++;
        if (sys_w_cycles_first < 0) sys_w_cycles_first = cycle;
        sys_w_cycles_last = cycle;
        if (sys_req.w.last) begin
          sys_w_collect.due = cycle + sys_latency + $urandom_range(0, sys_jitter);
          sys_w_collect.resp = sys_slverr_next ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          sys_slverr_next = 0;
          if (is_device(longint'(sys_w_collect.ax.addr))) sys_w_collect.resp = device_resp;
          if (sys_w_collect.data.size() != sys_w_collect.ax.len + 1) fail("system W beat count");
          sys_w_done.push_back(sys_w_collect);
          sys_w_active = 0;
        end
      end
      if (sys_req.ar_valid && sys_rsp.ar_ready) begin
        automatic sys_read_t item;
        if (is_device(longint'(sys_req.ar.addr))) begin
          device_reads++;
          if (!device_open) fail("device read sent while the slot should answer");
        end
        item.ax   = sys_req.ar;
        item.beat = 0;
        item.due  = cycle + sys_latency + $urandom_range(0, sys_jitter);
        sys_reads.push_back(item);
      end

      // B: any due write that is the oldest of its ID
      sys_rsp.b_valid <= 1'b0;
      if ($urandom_range(0, 99) >= b_stall_pct) begin
        for (int i = 0; i < sys_w_done.size(); i++) begin
          automatic bit older_same = 0;
          for (int j = 0; j < i; j++)
          if (sys_w_done[j].ax.id == sys_w_done[i].ax.id) older_same = 1;
          if (!older_same && sys_w_done[i].due <= cycle) begin
            automatic sys_write_t item = sys_w_done[i];
            for (int k = 0; k <= item.ax.len; k++) begin
              automatic longint address = beat_address(item.ax, k);
              automatic longint aligned = (address / 8) * 8;
              for (int lane = 0; lane < 8; lane++) begin
                if (item.strb[k][lane]) memory[aligned+lane] = item.data[k][8*lane+:8];
              end
            end
            sys_rsp.b_valid <= 1'b1;
            sys_rsp.b.id <= item.ax.id;
            sys_rsp.b.resp <= item.resp;
            sys_w_done.delete(i);
            break;
          end
        end
      end

      // R: one beat of a random due read that is the oldest of its ID
      sys_rsp.r_valid <= 1'b0;
      if ($urandom_range(0, 99) >= r_stall_pct && sys_reads.size() > 0) begin
        automatic int pick = r_interleave ? $urandom_range(0, sys_reads.size() - 1) : 0;
        for (int n = 0; n < sys_reads.size(); n++) begin
          automatic int i = (pick + n) % sys_reads.size();
          automatic bit older_same = 0;
          for (int j = 0; j < i; j++) if (sys_reads[j].ax.id == sys_reads[i].ax.id) older_same = 1;
          if (!older_same && sys_reads[i].due <= cycle) begin
            automatic sys_read_t item = sys_reads[i];
            automatic longint address = beat_address(item.ax, item.beat);
            automatic longint aligned = (address / 8) * 8;
            automatic logic [63:0] data;
            for (int lane = 0; lane < 8; lane++)
            data[8*lane+:8] = read_byte(memory, aligned + lane);
            sys_rsp.r_valid <= 1'b1;
            sys_rsp.r.id <= item.ax.id;
            sys_rsp.r.data <= data;
            sys_rsp.r.resp <= AXI_RESP_OKAY;
            sys_rsp.r.last <= (item.beat == item.ax.len);
            sys_r_beats_total++;
            item.beat++;
            if (item.beat > item.ax.len) sys_reads.delete(i);
            else sys_reads[i] = item;
            break;
          end
        end
      end

      sys_rsp.aw_ready <= ($urandom_range(0, 99) >= sys_stall_pct);
      sys_rsp.w_ready <= ($urandom_range(
          0, 99
      ) >= sys_stall_pct) && (sys_w_active || sys_aw_queue.size() != 0) && !w_block;
      sys_rsp.ar_ready <= ($urandom_range(0, 99) >= sys_stall_pct) && !ar_block;
    end
  end

  // ==========================================================================
  // Epoch control
  // ==========================================================================
  // Commit follows the core contract: nothing outstanding at the core and
  // every accepted write complete.
  task automatic wait_quiet();
    int guard = 0;
    forever begin
      bit busy = 0;
      foreach (writes_out[id]) if (writes_out[id] != 0) busy = 1;
      foreach (reads_out[id]) if (reads_out[id].size() != 0) busy = 1;
      if (!busy) break;
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        fail("core side never went quiet");
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic do_commit();
    wait_quiet();
    foreach (write_queue[i]) released.push_back(write_queue[i].ax);
    write_queue = {};
    committed = logical;
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
  endtask

  // Recovery: discard the open epoch and drop reads in flight
  task automatic do_discard();
    discard = 1'b1;
    drain   = 1'b1;
    @(negedge clk);
    discard = 1'b0;
    write_queue = {};
    logical = committed;
    writes_out.delete();
    b_expect.delete();
    reads_out.delete();
    while (!drained) @(negedge clk);
    repeat (4) @(negedge clk);
    drain = 1'b0;
    @(negedge clk);
  endtask

  task automatic wait_empty();
    int guard = 0;
    while (!empty || !release_idle) begin
      @(posedge clk);
      guard++;
      if (guard > 50000) begin
        fail("buffer never drained");
        break;
      end
    end
    repeat (sys_latency + sys_jitter + 8) @(posedge clk);
  endtask

  task automatic check_memory();
    foreach (committed[address]) begin
      if (read_byte(memory, address) !== committed[address]) begin
        fail(
            $sformatf(
            "memory %h is %h, committed %h", address, read_byte(memory, address), committed[address]
            ));
        break;
      end
    end
    if (released.size() != 0)
      fail($sformatf("%0d committed writes never released", released.size()));
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic axi_ax_t make_ax(int id, longint addr, int len, int size, logic [1:0] burst);
    axi_ax_t ax;
    ax = '0;
    ax.id = AXI_ID_W'(id);
    ax.addr = AXI_ADDR_W'(addr);
    ax.len = AXI_LEN_W'(len);
    ax.size = 3'(size);
    ax.burst = burst;
    ax.cache = 4'h3;
    ax.qos = 4'(id);
    return ax;
  endfunction

  task automatic write_random(int id, longint addr, int len, int size, logic [1:0] burst,
                              bit full_strobes = 1);
    logic [63:0] data[$];
    logic [7:0] strb[$];
    axi_ax_t ax = make_ax(id, addr, len, size, burst);
    for (int k = 0; k <= len; k++) begin
      logic [7:0] lanes = beat_lanes(ax, k);
      data.push_back({$urandom, $urandom});
      strb.push_back(full_strobes ? lanes : (lanes & 8'($urandom)));
    end
    send_write(ax, data, strb);
  endtask

  task automatic read_at(int id, longint addr, int len, int size, logic [1:0] burst);
    send_read(make_ax(id, addr, len, size, burst));
  endtask

  task automatic wait_reads();
    int guard = 0;
    forever begin
      bit busy = 0;
      foreach (reads_out[id]) if (reads_out[id].size() != 0) busy = 1;
      if (!busy) break;
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        fail("reads never completed");
        break;
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_held_until_commit();
    for (int i = 0; i < 6; i++) write_random(i % 3, 'h1000 + i * 128, 15, 3, AXI_BURST_INCR);
    repeat (200) @(posedge clk);
    if (sys_writes != 0) fail("write left before commit");
    if (b_count != 6) fail($sformatf("%0d early B, expected 6", b_count));
    do_commit();
    wait_empty();
    if (sys_writes != 6) fail($sformatf("%0d writes released, expected 6", sys_writes));
    check_memory();
  endtask

  // Overlapping bursts under different IDs, memory completing IDs out of order
  task automatic test_release_order();
    sys_jitter = 40;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 8; i++) begin
        write_random(i % 4, 'h2000 + (i % 3) * 8, $urandom_range(0, 3), 3, AXI_BURST_INCR, 0);
      end
      do_commit();
    end
    wait_empty();
    check_memory();
  endtask

  task automatic test_discard();
    for (int i = 0; i < 4; i++) write_random(1, 'h3000 + i * 64, 7, 3, AXI_BURST_INCR);
    do_commit();
    for (int i = 0; i < 5; i++) write_random(2, 'h3000 + i * 32, 3, 3, AXI_BURST_INCR);
    wait_quiet();
    do_discard();
    for (int i = 0; i < 2; i++) write_random(3, 'h3100 + i * 8, 0, 3, AXI_BURST_INCR);
    do_commit();
    wait_empty();
    if (sys_writes != 6) fail($sformatf("%0d writes released, expected 6", sys_writes));
    check_memory();
  endtask

  // A read under ID 2 covering part of a held write under ID 1
  task automatic test_read_partial_overlap();
    write_random(1, 'h4000, 7, 3, AXI_BURST_INCR, 0);
    read_at(2, 'h4020, 7, 3, AXI_BURST_INCR);
    read_at(2, 'h4038, 1, 3, AXI_BURST_INCR);
    wait_reads();
    do_commit();
    read_at(3, 'h4010, 3, 3, AXI_BURST_INCR);
    wait_reads();
    wait_empty();
    check_memory();
    if (ce_count != 0 || ue_count != 0) fail("check error raised with no fault injected");
  endtask

  task automatic test_narrow_wrap();
    write_random(1, 'h5004, 7, 2, AXI_BURST_INCR, 0);
    write_random(2, 'h5038, 3, 3, AXI_BURST_WRAP, 0);
    write_random(3, 'h5011, 3, 0, AXI_BURST_FIXED, 0);
    write_random(1, 'h5022, 5, 1, AXI_BURST_INCR, 0);
    read_at(4, 'h5000, 15, 3, AXI_BURST_INCR);
    read_at(5, 'h5024, 7, 2, AXI_BURST_WRAP);
    read_at(4, 'h5011, 3, 0, AXI_BURST_FIXED);
    read_at(6, 'h5003, 9, 0, AXI_BURST_INCR);
    read_at(5, 'h5030, 15, 3, AXI_BURST_WRAP);
    wait_reads();
    do_commit();
    read_at(4, 'h5000, 15, 3, AXI_BURST_INCR);
    read_at(7, 'h5028, 3, 1, AXI_BURST_WRAP);
    wait_reads();
    wait_empty();
    check_memory();
  endtask

  // Narrow, wrapping and fixed bursts at the size of the formal proofs
  // (4 bursts, 16 beats). Each epoch fills the ring, so the second one
  // wraps both the descriptors and the ring places.
  task automatic test_narrow_wrap_small();
    if (BURSTS != 4 || BEATS != 16) fail("needs BURSTS=4 and BEATS=16");
    hw_bursts = 7'(BURSTS);
    hw_beats  = 10'(BEATS);
    write_random(1, 'h5004, 3, 2, AXI_BURST_INCR, 0);
    write_random(2, 'h5038, 3, 3, AXI_BURST_WRAP, 0);
    write_random(3, 'h5011, 3, 0, AXI_BURST_FIXED, 0);
    write_random(1, 'h5022, 3, 1, AXI_BURST_WRAP, 0);
    read_at(4, 'h5000, 7, 3, AXI_BURST_INCR);
    read_at(5, 'h5024, 7, 2, AXI_BURST_WRAP);
    read_at(4, 'h5011, 3, 0, AXI_BURST_FIXED);
    read_at(6, 'h5003, 9, 0, AXI_BURST_INCR);
    wait_reads();
    do_commit();
    write_random(2, 'h503c, 7, 2, AXI_BURST_WRAP, 0);
    write_random(3, 'h5006, 3, 1, AXI_BURST_INCR, 0);
    write_random(1, 'h5001, 3, 0, AXI_BURST_INCR, 0);
    read_at(7, 'h5000, 15, 3, AXI_BURST_INCR);
    read_at(5, 'h5028, 3, 1, AXI_BURST_WRAP);
    read_at(6, 'h5020, 7, 2, AXI_BURST_WRAP);
    wait_reads();
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // Eight reads in flight, same and mixed IDs, some overlapping held writes
  task automatic test_reads_8_outstanding();
    r_stall_pct = 30;
    for (int i = 0; i < 4; i++) write_random(9, 'h6000 + i * 64, 3, 3, AXI_BURST_INCR, 0);
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 8; i++) begin
        int id = (round < 2) ? 5 : $urandom_range(4, 6);
        read_at(id, 'h6000 + $urandom_range(0, 31) * 8, $urandom_range(0, 7), 3, AXI_BURST_INCR);
      end
      wait_reads();
    end
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // Read of a released write whose system B arrives before the merge
  task automatic test_pin_before_merge();
    sys_latency = 2;
    sys_jitter  = 0;
    write_random(1, 'h7000, 15, 3, AXI_BURST_INCR, 0);
    do_commit();
    repeat (6) @(posedge clk);
    read_at(0, 'h7008, 15, 3, AXI_BURST_INCR);
    read_at(1, 'h7040, 3, 3, AXI_BURST_INCR);
    wait_reads();
    wait_empty();
    check_memory();
  endtask

  // Discard while a read is copying a held burst
  task automatic test_discard_during_merge();
    sys_latency = 60;
    write_random(1, 'h7800, 15, 3, AXI_BURST_INCR, 0);
    read_at(1, 'h7800, 15, 3, AXI_BURST_INCR);
    repeat (3) @(posedge clk);
    do_discard();
    write_random(2, 'h7800, 15, 3, AXI_BURST_INCR, 0);
    read_at(2, 'h7800, 15, 3, AXI_BURST_INCR);
    wait_reads();
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // A read held at the ingress while a younger write completes must not see
  // that write.
  task automatic test_later_write_not_merged();
    write_random(1, 'h7c00, 3, 3, AXI_BURST_INCR, 0);
    ar_block = 1;
    read_at(2, 'h7d00, 0, 3, AXI_BURST_INCR);
    repeat (4) @(posedge clk);
    read_at(3, 'h7c00, 3, 3, AXI_BURST_INCR);
    write_random(4, 'h7c08, 1, 3, AXI_BURST_INCR, 0);
    repeat (10) @(posedge clk);
    ar_block = 0;
    wait_reads();
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // Reads accepted behind a stalled system AR, then write beats stored
  // after them. Each read must stay ripe however many beats follow it.
  task automatic test_read_behind_stalled_ar();
    int sweep[] = '{16, 33, 48, 63, 64, 65, 97, 112, 129};
    foreach (sweep[n]) begin
      int beats = sweep[n];
      ar_block = 1;
      read_at(1, 'h40000 + n * 'h2000, 3, 3, AXI_BURST_INCR);
      read_at(2, 'h41000 + n * 'h2000, 3, 3, AXI_BURST_INCR);
      for (int k = 0; beats > 0; k++) begin
        int len = (beats > 16) ? 16 : beats;
        write_random(3, 'h60000 + n * 'h2000 + k * 'h80, len - 1, 3, AXI_BURST_INCR);
        beats -= len;
      end
      repeat (100) @(posedge clk);
      ar_block = 0;
      wait_reads();
      if (errors != 0) begin
        fail($sformatf("read hung behind %0d write beats", sweep[n]));
        return;
      end
      do_commit();
      wait_empty();
    end
    check_memory();
  endtask

  // A read waits while a full buffer of younger bursts is stored, one of
  // them to its own address. It must not see that write.
  task automatic test_read_behind_full_buffer();
    hw_bursts = 7'd127;
    hw_beats  = 10'd1023;
    write_random(1, 'h50000, 0, 3, AXI_BURST_INCR);
    do_commit();
    wait_empty();
    ar_block = 1;
    read_at(1, 'h51000, 0, 3, AXI_BURST_INCR);
    read_at(2, 'h50000, 0, 3, AXI_BURST_INCR);
    for (int k = 0; k < BURSTS; k++) begin
      write_random(3, (k == 0) ? 'h50000 : 'h52000 + k * 8, 0, 3, AXI_BURST_INCR);
    end
    repeat (20) @(posedge clk);
    ar_block = 0;
    wait_reads();
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // A high-water mark of 0 acts as a mark of 1.
  task automatic mark_zero(logic [6:0] bursts, logic [9:0] beats, longint addr);
    hw_bursts = bursts;
    hw_beats  = beats;
    repeat (4) @(posedge clk);
    if (hw_close || aw_hold) begin
      fail($sformatf("close requested with the buffer empty (marks %0d, %0d)", bursts, beats));
      return;
    end
    fork
      write_random(1, addr, 3, 3, AXI_BURST_INCR);
      begin
        repeat (500) @(posedge clk);
        fail($sformatf("write never entered the empty buffer (marks %0d, %0d)", bursts, beats));
      end
    join_any
    disable fork;
    if (errors != 0) return;
    repeat (4) @(posedge clk);
    if (!hw_close) fail($sformatf("no close with one burst held (marks %0d, %0d)", bursts, beats));
    do_commit();
    wait_empty();
    if (hw_close) fail("close still requested after the buffer drained");
  endtask

  task automatic test_hw_mark_zero();
    mark_zero(7'd0, 10'd384, 'h58000);
    if (errors == 0) mark_zero(7'd56, 10'd0, 'h58100);
    if (errors == 0) mark_zero(7'd0, 10'd0, 'h58200);
    hw_bursts = 7'd56;
    hw_beats  = 10'd384;
    check_memory();
  endtask

  // Exclusive accesses leave the system port as normal ones.
  int locked_sys = 0;

  always @(posedge clk) begin
    if (rst_n && sys_req.aw_valid && sys_rsp.aw_ready && sys_req.aw.lock) locked_sys++;
    if (rst_n && sys_req.ar_valid && sys_rsp.ar_ready && sys_req.ar.lock) locked_sys++;
  end

  task automatic test_exclusive_as_normal();
    axi_ax_t ax;
    logic [63:0] data[$];
    logic [7:0] strb[$];
    check_sys_aw = 0;
    ax = make_ax(1, 'h5a000, 0, 3, AXI_BURST_INCR);
    ax.lock = 1'b1;
    send_read(ax);
    wait_reads();
    data.push_back({$urandom, $urandom});
    strb.push_back(8'hFF);
    send_write(ax, data, strb);
    do_commit();
    wait_empty();
    ax.addr = AXI_ADDR_W'(DEVICE_BASE + 'h200);
    send_write(ax, data, strb);
    do_commit();
    send_read(ax);
    wait_reads();
    do_commit();
    if (locked_sys != 0) fail($sformatf("%0d exclusive accesses at the system port", locked_sys));
    check_memory();
  endtask

  // Fail-stop with a W beat presented and WREADY low: the beat keeps its
  // payload until its handshake and the beats after it have zero strobes.
  task automatic failstop_presented(longint addr);
    sys_stall_pct = 0;
    w_block = 1;
    write_random(1, addr, 15, 3, AXI_BURST_INCR);
    if (!is_device(addr)) do_commit();
    while (!sys_req.w_valid) @(posedge clk);
    repeat (4) @(posedge clk);
    if (sys_req.w.strb != 8'hFF) fail("presented beat without full strobes");
    @(negedge clk);
    failstop = 1'b1;
    repeat (10) @(posedge clk);
    if (!presented_at_failstop) fail("no beat presented at fail-stop");
    w_block = 0;
    repeat (100) @(posedge clk);
    if (presented_at_failstop) fail("presented beat never taken");
    if (strobed_after_failstop != 0)
      fail($sformatf("%0d beats with strobes after the presented one", strobed_after_failstop));
  endtask

  task automatic test_failstop_presented_beat();
    failstop_presented('h5c000);
  endtask

  task automatic test_ni_failstop_presented_beat();
    failstop_presented(DEVICE_BASE + 'h400);
  endtask

  // Single flip corrected on release and merge, double flip leaves with zero strobes
  task automatic test_bit_flips();
    fork
      begin
        @(posedge clk iff u_dut.ring_wen);
        force u_dut.ring_wdata[5] = ~u_dut.u_write.i_w.w.data[5];
        @(posedge clk);
        release u_dut.ring_wdata[5];
      end
      write_random(1, 'h8000, 3, 3, AXI_BURST_INCR, 0);
    join
    read_at(2, 'h8000, 3, 3, AXI_BURST_INCR);
    wait_reads();
    if (ce_count == 0) fail("single flip in the beat store not reported");
    do_commit();
    wait_empty();
    check_memory();

    // Window data flip on the system read path
    ce_count = 0;
    fork
      begin
        @(posedge clk iff sys_rsp.r_valid);
        force u_dut.u_read.sys_check[2] = ~u_dut.u_read.u_sys_enc.o_check[2];
        @(posedge clk);
        release u_dut.u_read.sys_check[2];
      end
      read_at(2, 'h8100, 0, 3, AXI_BURST_INCR);
    join
    wait_reads();
    if (ce_count == 0) fail("single flip in a window not reported");

    // Double flip: the beat leaves with zero strobes and the port check fires
    port_count = 0;
    fork
      begin
        @(posedge clk iff u_dut.ring_wen);
        force u_dut.ring_wdata[9:8] = ~u_dut.u_write.i_w.w.data[9:8];
        @(posedge clk);
        release u_dut.ring_wdata[9:8];
      end
      write_random(1, 'h8200, 0, 3, AXI_BURST_INCR, 0);
    join
    committed = logical;
    committed.delete('h8200);
    for (int lane = 0; lane < 8; lane++) committed.delete('h8200 + lane);
    foreach (write_queue[i]) released.push_back(write_queue[i].ax);
    write_queue = {};
    wait_quiet();
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    wait_empty();
    if (port_count == 0) fail("double flip not caught at the port");
    for (int lane = 0; lane < 8; lane++) begin
      if (memory.exists('h8200 + lane)) fail("corrupted beat reached memory");
    end

    // Address parity from core 1 failing where the descriptor is formed.
    // The burst gets SLVERR instead of an early B.
    port_count  = 0;
    aw_par_flip = 1;
    write_random(3, 'h8300, 0, 3, AXI_BURST_INCR, 0);
    expect_slverr(3);
    aw_par_flip = 0;
    do_commit();
    wait_empty();
    if (port_count == 0) fail("descriptor flip not caught at the port");
    for (int lane = 0; lane < 8; lane++) begin
      if (memory.exists('h8300 + lane)) fail("beat of a failed descriptor left with strobes");
    end
  endtask

  // A strobe flipped in the ring is caught by the check bits, which fold in
  // core 1's strobes. The merge takes no byte of the beat, and the beat
  // leaves the port with zero strobes. Both raise their sources.
  task automatic test_ring_strobe_flip();
    sys_latency = 40;
    fork
      begin
        @(posedge clk iff u_dut.ring_wen);
        force u_dut.ring_wdata[AXI_DATA_W+2] = ~u_dut.u_write.i_w.w.strb[2];
        @(posedge clk);
        release u_dut.ring_wdata[AXI_DATA_W+2];
      end
      write_random(1, 'h8400, 1, 3, AXI_BURST_INCR, 1);
    join
    ue_count     = 0;
    ce_count     = 0;
    check_r_data = 0;
    read_at(2, 'h8400, 1, 3, AXI_BURST_INCR);
    wait_reads();
    check_r_data = 1;
    if (ue_count == 0) fail("strobe flip in the ring not caught by the merge");
    if (ce_count != 0) fail("strobe flip in the ring taken as correctable");

    port_count = 0;
    committed  = logical;
    for (int lane = 0; lane < 8; lane++) committed.delete('h8400 + lane);
    foreach (write_queue[i]) released.push_back(write_queue[i].ax);
    write_queue = {};
    wait_quiet();
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    wait_empty();
    if (port_count == 0) fail("strobe flip in the ring not caught at the port");
    for (int lane = 0; lane < 8; lane++) begin
      if (memory.exists('h8400 + lane)) fail("beat with a flipped strobe reached memory");
    end
    for (int lane = 0; lane < 8; lane++) begin
      if (!memory.exists('h8408 + lane)) fail("clean beat after the flipped one did not reach memory");
    end
  endtask

  // ==========================================================================
  // Descriptor flips
  // ==========================================================================
  // Bits are flipped in the newest descriptor after its last beat is stored.
  // Range word: page 63:36, offset 35:24, first 23:12, last 11:0. Attribute
  // word: core 1 parity 38, ring 37:29, ID 28:25, length 24:17.
  localparam int RANGE_WORD = 0;
  localparam int ATTR_WORD = 1;

  task automatic flip_desc(int word, int first_bit, int second_bit = -1);
    int index = (int'(u_dut.u_write.tail_r) - 1) % BURSTS;
    while (!u_dut.u_write.stored_r[index]) @(negedge clk);

    if (word == RANGE_WORD) begin
      u_dut.u_write.desc_r[index].range[first_bit] = ~u_dut.u_write.desc_r[index].range[first_bit];
      if (second_bit >= 0)
        u_dut.u_write.desc_r[index].range[second_bit] =
            ~u_dut.u_write.desc_r[index].range[second_bit];
    end else begin
      u_dut.u_write.desc_r[index].attr[first_bit] = ~u_dut.u_write.desc_r[index].attr[first_bit];
      if (second_bit >= 0)
        u_dut.u_write.desc_r[index].attr[second_bit] =
            ~u_dut.u_write.desc_r[index].attr[second_bit];
    end
  endtask

  // The newest write of an ID is answered with SLVERR. A failed descriptor
  // gets its B only after the wait, so the change is made in time.
  task automatic expect_slverr(int id);
    b_expect[id][b_expect[id].size()-1] = AXI_RESP_SLVERR;
  endtask

  // Single flips are corrected wherever the descriptor is used. A flipped
  // page bit would hide the burst from the overlap compare, a flipped ring
  // bit would release the wrong beats, and a flipped ID bit would send the
  // wrong AW.
  task automatic test_desc_single_flips();
    write_random(1, 'h8400, 3, 3, AXI_BURST_INCR, 0);
    flip_desc(RANGE_WORD, 40);
    read_at(2, 'h8408, 1, 3, AXI_BURST_INCR);
    wait_reads();
    if (ce_count == 0) fail("single flip in a range word not reported");

    write_random(1, 'h8500, 3, 3, AXI_BURST_INCR, 0);
    flip_desc(ATTR_WORD, 29);
    write_random(2, 'h8600, 7, 3, AXI_BURST_INCR, 0);
    flip_desc(ATTR_WORD, 26);
    write_random(3, 'h8700, 1, 3, AXI_BURST_INCR, 0);
    flip_desc(RANGE_WORD, 5);
    read_at(4, 'h8700, 1, 3, AXI_BURST_INCR);
    wait_reads();
    do_commit();
    wait_empty();
    check_memory();
    if (ue_count != 0) fail("single descriptor flip reported as uncorrectable");
    if (port_count != 0) fail("single descriptor flip failed at the port");
  endtask

  // A double flip is detected. The burst leaves with zero strobes, so
  // nothing of it reaches memory, and CBUF_UE and PORT_CHK are raised.
  task automatic test_desc_double_flips();
    write_random(1, 'h8800, 3, 3, AXI_BURST_INCR, 0);
    flip_desc(ATTR_WORD, 29, 30);
    expect_slverr(1);
    write_random(2, 'h8900, 1, 3, AXI_BURST_INCR, 0);
    flip_desc(RANGE_WORD, 12, 0);
    expect_slverr(2);
    write_random(3, 'h8a00, 1, 3, AXI_BURST_INCR, 0);

    // A read of the second burst sees a word it cannot correct.
    check_r_data = 0;
    read_at(4, 'h8900, 1, 3, AXI_BURST_INCR);
    wait_reads();
    check_r_data = 1;
    if (ue_count == 0) fail("double flip not reported by the read");

    committed = logical;
    for (int offset = 0; offset < 32; offset++) begin
      committed.delete('h8800 + offset);
      committed.delete('h8900 + offset);
    end
    foreach (write_queue[i]) released.push_back(write_queue[i].ax);
    write_queue = {};
    wait_quiet();
    ue_count = 0;
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    wait_empty();
    if (ue_count == 0) fail("double descriptor flip not reported at the release");
    if (port_count == 0) fail("burst of a failed descriptor not caught at the port");
    for (int offset = 0; offset < 32; offset++) begin
      if (memory.exists('h8800 + offset) || memory.exists('h8900 + offset)) begin
        fail("beat of a failed descriptor reached memory");
        break;
      end
    end
    check_memory();
  endtask

  // ==========================================================================
  // Stuck encoder inputs
  // ==========================================================================
  // One input of a descriptor encoder is stuck at 1 behind the branch to
  // the stored bits, so the check bits describe another AW than the one
  // stored. Address bit 20 is range bit 44, ID bit 0 attribute bit 25.
  localparam longint ADDR_BIT_20 = 'h100000;

  int stuck_aws = 0;

  always @(posedge clk) begin
    if (rst_n && sys_req.aw_valid && sys_rsp.aw_ready && sys_req.aw.addr[20]) stuck_aws++;
  end

  task automatic test_desc_encoder_stuck();
    // Address bit: CBUF_UE when the descriptor is formed and again when a
    // read selects the burst
    force u_dut.u_write.u_range_enc.i_data[44] = 1'b1;
    write_random(1, 'h9000, 3, 3, AXI_BURST_INCR);
    expect_slverr(1);
    repeat (4) @(posedge clk);
    release u_dut.u_write.u_range_enc.i_data[44];
    if (ue_count == 0) fail("stuck address bit at the encoder not reported");
    ue_count = 0;
    check_r_data = 0;
    read_at(2, 'h9008, 1, 3, AXI_BURST_INCR);
    wait_reads();
    check_r_data = 1;
    if (ue_count == 0) fail("read of a burst with a stuck address bit not reported");

    // ID bit: no early B, and SLVERR under the stored ID after the wait
    ue_count = 0;
    force u_dut.u_write.u_attr_enc.i_data[25] = 1'b1;
    write_random(2, 'h9100, 1, 3, AXI_BURST_INCR);
    expect_slverr(2);
    repeat (4) @(posedge clk);
    release u_dut.u_write.u_attr_enc.i_data[25];
    wait_quiet();
    if (ue_count == 0) fail("stuck ID bit at the encoder not reported");

    // Both bursts leave with zero strobes at their own address
    committed = logical;
    for (int offset = 0; offset < 32; offset++) begin
      committed.delete('h9000 + offset);
      committed.delete('h9100 + offset);
    end
    foreach (write_queue[i]) released.push_back(write_queue[i].ax);
    write_queue = {};
    port_count = 0;
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    wait_empty();
    if (port_count == 0) fail("burst of a poisoned descriptor not caught at the port");
    if (stuck_aws != 0) fail($sformatf("%0d system writes with address bit 20 set", stuck_aws));
    for (int offset = 0; offset < 32; offset++) begin
      if (memory.exists('h9000 + offset) || memory.exists('h9100 + offset)
          || memory.exists(ADDR_BIT_20 + 'h9000 + offset)) begin
        fail("beat of a poisoned descriptor reached memory");
        break;
      end
    end
    check_memory();
  endtask

  // A bit stuck in the candidate register's decoded address, after the
  // descriptor check. Core 1's parity fails in the candidate register, so
  // the burst leaves with zero strobes and PORT_CHK is raised.
  task automatic test_desc_decoder_stuck();
    write_random(1, 'h9200, 3, 3, AXI_BURST_INCR);
    committed = logical;
    for (int offset = 0; offset < 32; offset++) committed.delete('h9200 + offset);
    wait_quiet();
    foreach (write_queue[i]) released.push_back(write_queue[i].ax);
    write_queue = {};
    port_count = 0;
    check_sys_aw = 0;
    force u_dut.u_release.cand_ax_r.addr[20] = 1'b1;
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    wait_empty();
    release u_dut.u_release.cand_ax_r.addr[20];
    check_sys_aw = 1;
    if (port_count == 0) fail("AW that differs from core 1's parity not caught at the port");
    if (ue_count != 0) fail("fault after the descriptor check reported as uncorrectable");
    for (int offset = 0; offset < 32; offset++) begin
      if (memory.exists('h9200 + offset) || memory.exists(ADDR_BIT_20 + 'h9200 + offset)) begin
        fail("beat of a burst with a failed AW parity reached memory");
        break;
      end
    end
    check_memory();
  endtask

  // ==========================================================================
  // No early B for a failed descriptor
  // ==========================================================================
  // Each case runs three times: the recovery discards the epoch while the B
  // waits, a log reaction lets the B go as SLVERR after the wait, and a
  // fail-stop holds it for good. A B under a wrong ID fails the core-side
  // check as a B with no write.
  localparam int B_WAIT_CYCLES = 32;
  localparam int REACT_CYCLES = 6;

  typedef enum int {
    FAULT_AW_ID,
    FAULT_AW_ADDR,
    FLIP_ATTR_ID,
    FLIP_ATTR_CACHE
  } bad_desc_t;

  // One write of ID 2 whose descriptor goes bad. ID 2 with bit 0 stuck at 1
  // is stored as ID 3. Attribute bits 25 and 26 are ID bits 0 and 1, bits 7
  // and 8 cache bits 0 and 1.
  task automatic write_bad(bad_desc_t kind, longint addr);
    int ue_before = ue_count;
    case (kind)
      FAULT_AW_ID:   force u_dut.u_write.i_aw.ax.id[0] = 1'b1;
      FAULT_AW_ADDR: force u_dut.u_write.i_aw.ax.addr[20] = 1'b1;
      default:       ;
    endcase
    write_random(2, addr, 1, 3, AXI_BURST_INCR);
    case (kind)
      FAULT_AW_ID:   release u_dut.u_write.i_aw.ax.id[0];
      FAULT_AW_ADDR: release u_dut.u_write.i_aw.ax.addr[20];
      FLIP_ATTR_ID:  flip_desc(ATTR_WORD, 25, 26);
      FLIP_ATTR_CACHE: flip_desc(ATTR_WORD, 7, 8);
      default:       ;
    endcase
    repeat (4) @(negedge clk);
    if (ue_count == ue_before) fail($sformatf("%s not reported as CBUF_UE", kind.name()));
  endtask

  task automatic check_no_b(int b_before, string reaction);
    if (b_count != b_before) fail($sformatf("B given for a failed descriptor under %s", reaction));
  endtask

  // The burst stays in the buffer and is released with zero strobes, so
  // its bytes are dropped from the committed image.
  task automatic commit_bad(longint addr);
    committed = logical;
    for (int offset = 0; offset < 16; offset++) committed.delete(addr + offset);
    foreach (write_queue[i]) released.push_back(write_queue[i].ax);
    write_queue = {};
    wait_quiet();
    port_count = 0;
    check_sys_aw = 0;
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    wait_empty();
    check_sys_aw = 1;
    if (port_count == 0) fail("burst of a failed descriptor not caught at the port");
    for (int offset = 0; offset < 16; offset++) begin
      if (memory.exists(addr + offset) || memory.exists(ADDR_BIT_20 + addr + offset)) begin
        fail("beat of a failed descriptor reached memory");
        break;
      end
    end
    check_memory();
  endtask

  task automatic bad_desc_reactions(bad_desc_t wrong_id, bad_desc_t right_id);
    int b_before;

    // Recover: the discard drops the waiting B
    b_before = b_count;
    write_bad(wrong_id, 'hE000);
    repeat (REACT_CYCLES) @(posedge clk);
    check_no_b(b_before, "recover");
    do_discard();
    repeat (B_WAIT_CYCLES + 8) @(posedge clk);
    check_no_b(b_before, "recover");

    // Log: SLVERR under the right ID after the wait, and the younger write
    // behind it keeps its order
    b_before = b_count;
    write_bad(right_id, 'hE100);
    expect_slverr(2);
    write_random(1, 'hE200, 1, 3, AXI_BURST_INCR);
    if (b_count != b_before) fail("B given before the wait ended");
    wait_quiet();
    if (b_count != b_before + 2) fail("B responses missing after the wait");
    if (ue_cycle < 0 || b_cycle - ue_cycle < B_WAIT_CYCLES)
      fail($sformatf("last B %0d cycles after CBUF_UE", b_cycle - ue_cycle));
    commit_bad('hE100);

    // Fail-stop: the B never leaves, nor does any younger one
    b_before = b_count;
    write_bad(wrong_id, 'hE300);
    repeat (REACT_CYCLES) @(posedge clk);
    failstop = 1'b1;
    write_random(1, 'hE400, 1, 3, AXI_BURST_INCR);
    repeat (4 * B_WAIT_CYCLES) @(posedge clk);
    check_no_b(b_before, "fail-stop");
  endtask

  // A fault on core 0's AW ahead of the branch to storage and encoder
  task automatic test_desc_aw_fault();
    bad_desc_reactions(FAULT_AW_ID, FAULT_AW_ADDR);
  endtask

  // A double error in the attribute word before the B pointer reaches it
  task automatic test_desc_attr_double_b();
    bad_desc_reactions(FLIP_ATTR_ID, FLIP_ATTR_CACHE);
  endtask

  // A fence closing on a stalled release, then fail-stop: the presented
  // address completes, nothing new leaves, the presented beat keeps its
  // strobes and the started burst's later beats leave with zero strobes.
  int     strobed_after_failstop = 0;
  bit     failstop_seen = 0;
  bit     presented_at_failstop = 0;
  bit     w_waiting = 0;
  axi_w_t w_presented;

  always @(posedge clk) begin
    if (rst_n && w_waiting && (!sys_req.w_valid || sys_req.w !== w_presented))
      fail("presented W beat changed before its handshake");
    w_waiting   = rst_n && sys_req.w_valid && !sys_rsp.w_ready;
    w_presented = sys_req.w;
    if (failstop && !failstop_seen) presented_at_failstop = sys_req.w_valid;
    failstop_seen = failstop;
    if (failstop && sys_req.w_valid && sys_rsp.w_ready) begin
      if (presented_at_failstop) presented_at_failstop = 0;
      else if (sys_req.w.strb != '0) strobed_after_failstop++;
    end
  end

  task automatic test_fence_failstop();
    write_random(1, 'h9400, 7, 3, AXI_BURST_INCR);
    write_random(2, 'h9500, 7, 3, AXI_BURST_INCR);
    sys_stall_pct = 100;
    do_commit();
    while (!sys_req.aw_valid) @(posedge clk);
    admit = 2'b01;
    repeat (20) @(posedge clk);
    if (!sys_req.aw_valid) fail("presented address withdrawn");
    failstop = 1'b1;
    sys_stall_pct = 0;
    repeat (200) @(posedge clk);
    if (sys_writes != 1) fail($sformatf("%0d writes left under fail-stop, expected 1", sys_writes));
    if (strobed_after_failstop != 0) fail("beat with strobes left under fail-stop");
    for (int lane = 8; lane < 64; lane++) begin
      if (memory.exists('h9400 + lane) || memory.exists('h9500 + lane)) begin
        fail("fail-stop let data reach memory");
        break;
      end
    end
  endtask

  task automatic test_slverr();
    sys_slverr_next = 1;
    write_random(1, 'h9000, 1, 3, AXI_BURST_INCR);
    do_commit();
    wait_empty();
    if (werr_count == 0) fail("system error response not reported");
    check_memory();
  endtask

  // High water with the defaults scaled down
  task automatic test_full_buffer();
    hw_bursts = 7'd12;
    hw_beats  = 10'd100;
    for (int i = 0; i < 12; i++) write_random(i % 2, 'hA000 + i * 128, 7, 3, AXI_BURST_INCR);
    repeat (4) @(posedge clk);
    if (!hw_close || !aw_hold) fail("high water not signalled");
    read_at(3, 'hA000, 7, 3, AXI_BURST_INCR);
    wait_reads();
    do_commit();
    wait_empty();
    if (hw_close) fail("high water still signalled after the release");
    check_memory();
    hw_bursts = 7'd56;
    hw_beats  = 10'd384;
  endtask

  // Beats per cycle on W ingress, release and R, each measured from the
  // first to the last beat of a stream
  int w_take_count = 0;
  int w_take_first = -1;
  int w_take_last = 0;
  int r_take_count = 0;
  int r_take_first = -1;
  int r_take_last = 0;

  always @(posedge clk) begin
    if (u_dut.w_pop) begin
      w_take_count++;
      if (w_take_first < 0) w_take_first = cycle;
      w_take_last = cycle;
    end
    if (r_valid && r_ready) begin
      r_take_count++;
      if (r_take_first < 0) r_take_first = cycle;
      r_take_last = cycle;
    end
  end

  task automatic test_throughput();
    real ingress;
    real release_rate;
    real r_rate;
    int  beats;
    sys_stall_pct = 0;
    sys_latency = 4;
    sys_jitter = 0;
    r_interleave = 0;
    w_take_count = 0;
    w_take_first = -1;
    for (int i = 0; i < 16; i++) begin
      fork
        automatic int n = i;
        write_random(n % 8, 'hB000 + n * 128, 15, 3, AXI_BURST_INCR);
      join_none
    end
    wait fork;
    ingress = real'(w_take_count) / real'(w_take_last - w_take_first + 1);
    do_commit();
    sys_w_cycles_first = -1;
    beats = sys_w_beats;
    wait_empty();
    release_rate = real'(sys_w_beats - beats) / real'(sys_w_cycles_last - sys_w_cycles_first + 1);
    r_take_count = 0;
    r_take_first = -1;
    for (int i = 0; i < 32; i++) begin
      fork
        automatic int n = i;
        read_at(n % 8, 'hC000 + n * 128, 15, 3, AXI_BURST_INCR);
      join_none
    end
    wait fork;
    wait_reads();
    r_rate = real'(r_take_count) / real'(r_take_last - r_take_first + 1);
    $display("throughput: W ingress %.2f, release %.2f, R %.2f beats per cycle", ingress,
             release_rate, r_rate);
    if (ingress < 0.95) fail("W ingress below one beat per cycle");
    if (release_rate < 0.95) fail("release below one beat per cycle");
    if (r_rate < 0.95) fail("R return below one beat per cycle");
  endtask

  // Random traffic with commits and discards
  task automatic test_random();
    r_stall_pct = 20;
    b_stall_pct = 20;
    for (int epoch = 0; epoch < 12; epoch++) begin
      int ops = $urandom_range(4, 20);
      for (int n = 0; n < ops; n++) begin
        longint addr = 'hD000 + $urandom_range(0, 63) * 8;
        int size = $urandom_range(0, 3);
        int len = $urandom_range(0, 7);
        logic [1:0] burst = 2'($urandom_range(0, 2));
        if (burst == AXI_BURST_WRAP) len = (1 << $urandom_range(1, 3)) - 1;
        if (burst == AXI_BURST_INCR) addr = addr & ~longint'(511);
        addr = addr + $urandom_range(0, 7);
        if ($urandom_range(0, 2) == 0) read_at($urandom_range(0, 15), addr, len, size, burst);
        else write_random($urandom_range(0, 15), addr, len, size, burst, 0);
      end
      wait_reads();
      if ($urandom_range(0, 3) == 0) begin
        wait_quiet();
        do_discard();
      end else begin
        do_commit();
      end
    end
    wait_empty();
    check_memory();
  endtask

  // ==========================================================================
  // Pipeline model counterexamples
  // ==========================================================================
  // Two beats of one burst fill the two halves of one word, so the merge of
  // the second needs the word written in the cycle before.
  task automatic test_merge_beats_one_word();
    sys_latency = 40;
    write_random(1, 'hF800, 1, 2, AXI_BURST_INCR, 1);
    read_at(2, 'hF800, 0, 3, AXI_BURST_INCR);
    wait_reads();
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // Two one-beat bursts fill the two halves of one word. Their merges are
  // four cycles apart (pick, fetch and select between them), so the second
  // needs the word written four cycles before.
  task automatic test_merge_two_bursts_one_word();
    sys_latency = 40;
    write_random(1, 'hF900, 0, 2, AXI_BURST_INCR, 1);
    write_random(1, 'hF904, 0, 2, AXI_BURST_INCR, 1);
    read_at(2, 'hF900, 0, 3, AXI_BURST_INCR);
    wait_reads();
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // The first beats of the second burst miss the read and are stepped over
  // without a merge, so its last beat meets the word written five to seven
  // cycles before, which the held RAM read sees.
  task automatic test_merge_skip_beats();
    logic [63:0] data[$];
    logic [ 7:0] strb[$];
    sys_latency = 40;
    for (int skip = 1; skip <= 3; skip++) begin
      longint base = 'hFC00 + skip * 'h100;
      longint word = base + skip * 8;
      data = {{$urandom, $urandom}};
      strb = {8'h0F};
      send_write(make_ax(1, word, 0, 3, AXI_BURST_INCR), data, strb);
      data = {};
      strb = {};
      for (int beat = 0; beat <= skip; beat++) begin
        data.push_back({$urandom, $urandom});
        strb.push_back(beat == skip ? 8'hF0 : 8'hFF);
      end
      send_write(make_ax(1, base, skip, 3, AXI_BURST_INCR), data, strb);
      read_at(2, word, 0, 3, AXI_BURST_INCR);
      wait_reads();
    end
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // The system answers the read before its merge ends, so the window would
  // return before the last merge write had landed.
  task automatic test_merge_then_return();
    sys_latency = 1;
    sys_jitter  = 0;
    sys_stall_pct = 0;
    for (int round = 0; round < 8; round++) begin
      write_random(1, 'hFA00 + round * 64, round % 4, 3, AXI_BURST_INCR, 0);
      read_at(2, 'hFA00 + round * 64, 0, 3, AXI_BURST_INCR);
      wait_reads();
    end
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // A read of a released burst is compared in the cycle in which the
  // system B would let the burst be freed. The read is sent at every delay
  // over the window in which the B can arrive.
  task automatic test_free_during_compare();
    sys_latency = 4;
    sys_jitter  = 0;
    sys_stall_pct = 0;
    for (int delay = 0; delay < 24; delay++) begin
      write_random(1, 'hFB00 + delay * 64, 0, 3, AXI_BURST_INCR, 0);
      do_commit();
      repeat (delay) @(posedge clk);
      read_at(2, 'hFB00 + delay * 64, 0, 3, AXI_BURST_INCR);
      wait_reads();
      wait_empty();
    end
    check_memory();
  endtask

  // ==========================================================================
  // Non-idempotent accesses
  // ==========================================================================
  // Each one follows a close, so the tests commit before it.
  int ni_busy_cycles = 0;

  always @(posedge clk) if (rst_n && ni_busy) ni_busy_cycles++;

  task automatic write_device(int id, longint addr, int len, int seed);
    logic [63:0] data[$];
    logic [7:0] strb[$];
    axi_ax_t ax = make_ax(id, addr, len, 3, AXI_BURST_INCR);
    for (int k = 0; k <= len; k++) begin
      data.push_back({32'(seed), 32'(k * 'h01010101)});
      strb.push_back(8'hFF);
    end
    send_write(ax, data, strb);
  endtask

  // Same-ID unbuffered write, then buffered writes: per-ID B order holds.
  task automatic test_ni_b_order();
    sys_latency = 60;
    sys_jitter  = 0;
    device_resp = AXI_RESP_SLVERR;
    do_commit();
    write_device(3, DEVICE_BASE + 'h40, 3, 1);
    write_random(3, 'hE000, 3, 3, AXI_BURST_INCR);
    write_random(5, 'hE100, 0, 3, AXI_BURST_INCR);
    write_random(3, 'hE200, 1, 3, AXI_BURST_INCR);
    repeat (20) @(posedge clk);
    if (!ni_busy) fail("unbuffered write not outstanding");
    if (writes_out[3] != 3) fail("early B given ahead of an older same-ID unbuffered write");
    wait_quiet();
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // A device write is collected whole and sent once. After a rollback, and
  // the close that admits the held access again, the repeated write is
  // answered from the replay slot.
  task automatic test_ni_replay_write();
    device_resp = AXI_RESP_EXOKAY;
    write_random(1, 'hE000, 7, 3, AXI_BURST_INCR);
    do_commit();
    begin
      int sent_before = w_beats_sent;
      int at_send = -1;
      fork
        begin
          @(posedge clk iff (sys_req.aw_valid && (longint'(sys_req.aw.addr) >= DEVICE_BASE && longint'(sys_req.aw.addr) < DEVICE_END)));
          at_send = w_beats_sent - sent_before;
        end
        write_device(2, DEVICE_BASE + 'h100, 15, 7);
      join
      if (at_send != 16) fail($sformatf("device write sent after %0d of 16 beats", at_send));
    end
    wait_quiet();
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
    do_discard();
    do_commit();
    device_open = 0;
    write_device(2, DEVICE_BASE + 'h100, 15, 7);
    wait_quiet();
    repeat (sys_latency + sys_jitter + 8) @(posedge clk);
    if (device_writes != 1) fail($sformatf("%0d device writes after the replay", device_writes));
    if (replay_count != 0) fail("identical repeat reported as a replay mismatch");
    do_commit();
    device_open = 1;
    write_random(1, 'hE100, 3, 3, AXI_BURST_INCR);
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // A flip in the replay slot is corrected when the slot answers the
  // repeated read.
  task automatic test_ni_slot_flip();
    do_commit();
    fork
      begin
        @(posedge clk iff u_dut.u_ni.ram_wen);
        force u_dut.u_ni.ram_wdata[7] = ~u_dut.u_ni.i_r.data[7];
        @(posedge clk);
        release u_dut.u_ni.ram_wdata[7];
      end
      read_at(3, DEVICE_BASE + 'h600, 3, 3, AXI_BURST_INCR);
    join
    wait_reads();
    do_discard();
    do_commit();
    device_open = 0;
    read_at(3, DEVICE_BASE + 'h600, 3, 3, AXI_BURST_INCR);
    wait_reads();
    if (ce_count == 0) fail("single flip in the replay slot not reported");
    if (ue_count != 0) fail("single flip in the replay slot reported as uncorrectable");
    if (device_reads != 1) fail($sformatf("%0d device reads, expected 1", device_reads));
  endtask

  // Two flips in the replay slot. A repeated read answers the failing beat
  // as SLVERR with zero data, and the beat of a device write that fails
  // leaves with zero strobes. Both raise their sources.
  int r_error_beats = 0;
  bit count_r_errors = 0;

  always @(posedge clk) begin
    if (count_r_errors && r_valid && r_ready && r.resp == AXI_RESP_SLVERR) begin
      r_error_beats++;
      if (r.data != '0) fail("R beat with an error response carries data");
    end
  end

  task automatic test_ni_slot_double();
    do_commit();
    fork
      begin
        @(posedge clk iff u_dut.u_ni.ram_wen);
        force u_dut.u_ni.ram_wdata[8:7] = ~u_dut.u_ni.i_r.data[8:7];
        @(posedge clk);
        release u_dut.u_ni.ram_wdata[8:7];
      end
      read_at(3, DEVICE_BASE + 'h680, 3, 3, AXI_BURST_INCR);
    join
    wait_reads();
    do_discard();
    do_commit();
    device_open    = 0;
    check_r_data   = 0;
    count_r_errors = 1;
    read_at(3, DEVICE_BASE + 'h680, 3, 3, AXI_BURST_INCR);
    wait_reads();
    check_r_data   = 1;
    count_r_errors = 0;
    if (ue_count == 0) fail("double flip in the replay slot not reported");
    if (r_error_beats != 1) fail($sformatf("%0d R beats with SLVERR, expected 1", r_error_beats));
    if (device_reads != 1) fail($sformatf("%0d device reads, expected 1", device_reads));
    device_open = 1;
    do_commit();

    port_count = 0;
    fork
      begin
        @(posedge clk iff u_dut.u_ni.ram_wen);
        force u_dut.u_ni.ram_wdata[8:7] = ~u_dut.u_ni.i_w.w.data[8:7];
        @(posedge clk);
        release u_dut.u_ni.ram_wdata[8:7];
      end
      write_device(2, DEVICE_BASE + 'h700, 3, 5);
    join
    wait_quiet();
    repeat (sys_latency + sys_jitter + 8) @(posedge clk);
    if (port_count == 0) fail("double flip in a device write not caught at the port");
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
    for (int lane = 0; lane < 8; lane++) begin
      if (memory.exists(DEVICE_BASE + 'h700 + lane)) fail("corrupted device beat reached memory");
    end
    if (!memory.exists(DEVICE_BASE + 'h708)) fail("clean device beat did not reach memory");
  endtask

  // A mismatch after beat 3 of a device write: nothing of it reaches the
  // device, and the repeated write is sent once.
  task automatic test_ni_write_cut();
    int sent_before;
    do_commit();
    sent_before = w_beats_sent;
    fork
      write_device(5, DEVICE_BASE + 'h700, 15, 9);
      begin
        while (w_beats_sent - sent_before < 3) @(negedge clk);
        w_drop  = 1'b1;
        discard = 1'b1;
        drain   = 1'b1;
        @(negedge clk);
        discard = 1'b0;
      end
    join
    write_queue = {};
    logical = committed;
    writes_out.delete();
    b_expect.delete();
    while (!drained) @(negedge clk);
    repeat (sys_latency + sys_jitter + 8) @(negedge clk);
    drain  = 1'b0;
    w_drop = 1'b0;
    if (device_writes != 0) fail("part of a cut device write reached the device");
    if (ni_busy_cycles != 0) fail("cut device write went out");
    write_device(5, DEVICE_BASE + 'h700, 15, 9);
    wait_quiet();
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // A repeated access that differs from the slot raises the replay source
  // and is not sent again.
  task automatic test_ni_replay_differs();
    do_commit();
    write_device(4, DEVICE_BASE + 'h200, 3, 1);
    wait_quiet();
    do_discard();
    device_open  = 0;
    check_b_resp = 0;
    write_device(4, DEVICE_BASE + 'h200, 3, 2);
    wait_quiet();
    check_b_resp = 1;
    if (replay_count == 0) fail("write with other data not reported");
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
    device_open = 1;
    do_commit();

    replay_count = 0;
    read_at(6, DEVICE_BASE + 'h300, 1, 3, AXI_BURST_INCR);
    wait_reads();
    do_discard();
    device_open  = 0;
    check_r_data = 0;
    read_at(6, DEVICE_BASE + 'h308, 1, 3, AXI_BURST_INCR);
    wait_reads();
    check_r_data = 1;
    if (replay_count == 0) fail("read at another address not reported");
    if (device_reads != 1) fail($sformatf("%0d device reads, expected 1", device_reads));
  endtask

  // A repeat at another length is answered as SLVERR with zero data and
  // the repeated request's own beat count. Slot beats past the stored
  // length are never checked, so no CBUF_CE or CBUF_UE comes of them.
  task automatic test_ni_repeat_length();
    do_commit();
    read_at(6, DEVICE_BASE + 'h340, 1, 3, AXI_BURST_INCR);
    wait_reads();
    do_discard();
    do_commit();
    device_open    = 0;
    check_r_data   = 0;
    count_r_errors = 1;
    read_at(6, DEVICE_BASE + 'h340, 3, 3, AXI_BURST_INCR);
    wait_reads();
    if (r_error_beats != 4) fail($sformatf("%0d SLVERR beats for a longer repeat", r_error_beats));
    read_at(6, DEVICE_BASE + 'h340, 0, 3, AXI_BURST_INCR);
    wait_reads();
    if (r_error_beats != 5) fail($sformatf("%0d SLVERR beats after a shorter repeat", r_error_beats));
    check_r_data   = 1;
    count_r_errors = 0;
    if (replay_count == 0) fail("read repeated at another length not reported");
    if (device_reads != 1) fail($sformatf("%0d device reads, expected 1", device_reads));
    device_open = 1;
    do_commit();

    // Longer repeated write
    replay_count = 0;
    write_device(4, DEVICE_BASE + 'h280, 1, 6);
    wait_quiet();
    do_discard();
    do_commit();
    device_open  = 0;
    check_b_resp = 0;
    write_device(4, DEVICE_BASE + 'h280, 3, 6);
    wait_quiet();
    check_b_resp = 1;
    if (replay_count == 0) fail("write repeated at another length not reported");
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
    if (ce_count != 0 || ue_count != 0) fail("slot beats past the stored length were checked");
  endtask

  // A single flip in a stored device write beat before the repeat. The
  // compare takes the corrected beat, so CBUF_CE is raised and REPLAY not.
  task automatic test_ni_slot_flip_write();
    do_commit();
    write_device(2, DEVICE_BASE + 'h780, 3, 4);
    wait_quiet();
    repeat (sys_latency + sys_jitter + 8) @(posedge clk);
    u_dut.u_ni.u_slot_ram.g_flops.mem[1][9] = ~u_dut.u_ni.u_slot_ram.g_flops.mem[1][9];
    do_discard();
    do_commit();
    device_open = 0;
    write_device(2, DEVICE_BASE + 'h780, 3, 4);
    wait_quiet();
    if (ce_count == 0) fail("single flip in a stored write beat not reported");
    if (ue_count != 0) fail("single flip in a stored write beat reported as uncorrectable");
    if (replay_count != 0) fail("single flip in a stored write beat reported as a replay mismatch");
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
  endtask

  // A strobe flipped in a stored device write beat. The beat leaves with
  // zero strobes and raises the port source, and the next beat is clean.
  task automatic test_ni_slot_strobe_flip();
    do_commit();
    port_count = 0;
    fork
      begin
        @(posedge clk iff u_dut.u_ni.ram_wen);
        force u_dut.u_ni.ram_wdata[AXI_DATA_W+ECC_CHECK_W+3] = ~u_dut.u_ni.i_w.w.strb[3];
        @(posedge clk);
        release u_dut.u_ni.ram_wdata[AXI_DATA_W+ECC_CHECK_W+3];
      end
      write_device(2, DEVICE_BASE + 'h800, 3, 6);
    join
    wait_quiet();
    repeat (sys_latency + sys_jitter + 8) @(posedge clk);
    if (port_count == 0) fail("strobe flip in a device write not caught at the port");
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
    for (int lane = 0; lane < 8; lane++) begin
      if (memory.exists(DEVICE_BASE + 'h800 + lane)) fail("device beat with a flipped strobe reached memory");
    end
    if (!memory.exists(DEVICE_BASE + 'h808)) fail("clean device beat did not reach memory");
  endtask

  // Flips in the slot descriptor. Attribute word: length 24:17, QoS 3:0.
  // Range word: page 63:36, offset 35:24.
  task automatic flip_slot_desc(bit range_word, int first_bit, int second_bit = -1);
    if (range_word) begin
      u_dut.u_ni.slot_code_r.range[first_bit] = ~u_dut.u_ni.slot_code_r.range[first_bit];
      if (second_bit >= 0)
        u_dut.u_ni.slot_code_r.range[second_bit] = ~u_dut.u_ni.slot_code_r.range[second_bit];
    end else begin
      u_dut.u_ni.slot_code_r.attr[first_bit] = ~u_dut.u_ni.slot_code_r.attr[first_bit];
      if (second_bit >= 0)
        u_dut.u_ni.slot_code_r.attr[second_bit] = ~u_dut.u_ni.slot_code_r.attr[second_bit];
    end
  endtask

  // A single flip in the slot descriptor is corrected, both in the AW that
  // goes to the device and in the compare with the repeated write.
  task automatic test_ni_desc_single();
    do_commit();
    fork
      begin
        @(posedge clk iff u_dut.u_ni.aw_take);
        @(negedge clk);
        flip_slot_desc(1, 32);
      end
      write_device(2, DEVICE_BASE + 'h900, 15, 8);
    join
    wait_quiet();
    repeat (sys_latency + sys_jitter + 8) @(posedge clk);
    if (ce_count == 0) fail("single flip in the slot address not reported");
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
    if (!memory.exists(DEVICE_BASE + 'h900)) fail("device write did not reach its address");
    if (memory.exists(DEVICE_BASE + 'h800)) fail("device write reached the flipped address");

    ce_count = 0;
    flip_slot_desc(0, 20);
    do_discard();
    do_commit();
    device_open = 0;
    write_device(2, DEVICE_BASE + 'h900, 15, 8);
    wait_quiet();
    if (ce_count == 0) fail("single flip in the slot length not reported");
    if (ue_count != 0) fail("single flip in the slot descriptor reported as uncorrectable");
    if (replay_count != 0) fail("single flip in the slot descriptor taken as a replay mismatch");
    if (device_writes != 1) fail($sformatf("%0d device writes after the replay", device_writes));
    device_open = 1;
  endtask

  // A double flip in the slot descriptor before the send lets the write go
  // with zero strobes. A double flip before a repeat raises CBUF_UE and
  // answers the repeat with SLVERR.
  task automatic test_ni_desc_double();
    do_commit();
    port_count = 0;
    fork
      begin
        @(posedge clk iff u_dut.u_ni.aw_take);
        @(negedge clk);
        flip_slot_desc(0, 0, 1);
      end
      write_device(2, DEVICE_BASE + 'hA00, 15, 9);
    join
    wait_quiet();
    repeat (sys_latency + sys_jitter + 8) @(posedge clk);
    if (ue_count == 0) fail("double flip in the slot descriptor not reported at the send");
    if (port_count == 0) fail("double flip in the slot descriptor not caught at the port");
    for (int lane = 0; lane < 8; lane++) begin
      if (memory.exists(DEVICE_BASE + 'hA00 + lane)) fail("beat of a failed slot descriptor reached memory");
    end

    // Repeat against a slot whose descriptor is then flipped twice more
    do_commit();
    write_device(3, DEVICE_BASE + 'hB00, 3, 10);
    wait_quiet();
    repeat (sys_latency + sys_jitter + 8) @(posedge clk);
    ue_count     = 0;
    replay_count = 0;
    flip_slot_desc(1, 40, 44);
    do_discard();
    do_commit();
    device_open  = 0;
    check_b_resp = 0;
    write_device(3, DEVICE_BASE + 'hB00, 3, 10);
    wait_quiet();
    check_b_resp = 1;
    device_open  = 1;
    if (ue_count == 0) fail("double flip in the slot descriptor not reported at the repeat");
    if (replay_count == 0) fail("repeat against an uncorrectable slot descriptor not flagged");
  endtask

  // A device read outstanding at a drain keeps its data for the replay.
  task automatic test_ni_read_drain();
    sys_latency = 80;
    sys_jitter  = 0;
    do_commit();
    read_at(2, DEVICE_BASE + 'h400, 15, 3, AXI_BURST_INCR);
    repeat (10) @(posedge clk);
    if (!ni_busy) fail("device read not outstanding");
    discard = 1'b1;
    drain   = 1'b1;
    @(negedge clk);
    discard = 1'b0;
    write_queue = {};
    logical = committed;
    reads_out.delete();
    if (drained) fail("drained with a device read outstanding");
    while (!drained) @(negedge clk);
    if (sys_reads.size() != 0) fail("drain ended before the device answered");
    repeat (4) @(negedge clk);
    drain = 1'b0;
    @(negedge clk);
    if (r_beats != 0) fail("device data given to the cores after the discard");
    do_commit();
    device_open = 0;
    read_at(2, DEVICE_BASE + 'h400, 15, 3, AXI_BURST_INCR);
    read_at(2, 'hE000, 3, 3, AXI_BURST_INCR);
    wait_reads();
    if (r_beats != 20) fail($sformatf("%0d R beats, expected 20", r_beats));
    if (device_reads != 1) fail($sformatf("%0d device reads, expected 1", device_reads));
    if (replay_count != 0) fail("identical repeat reported as a replay mismatch");
  endtask

  // The buffer reaches high water. The close commits it, and the device
  // write that follows is sent after the released writes.
  task automatic test_ni_full_buffer();
    hw_bursts = 7'd12;
    hw_beats  = 10'd100;
    for (int i = 0; i < 12; i++) write_random(i % 2, 'hA000 + i * 128, 7, 3, AXI_BURST_INCR);
    repeat (4) @(posedge clk);
    if (!aw_hold) fail("high water not signalled");
    do_commit();
    write_device(2, DEVICE_BASE + 'h500, 7, 3);
    wait_quiet();
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
    do_commit();
    read_at(1, DEVICE_BASE + 'h500, 7, 3, AXI_BURST_INCR);
    wait_reads();
    if (device_reads != 1) fail($sformatf("%0d device reads, expected 1", device_reads));
    wait_empty();
    check_memory();
    hw_bursts = 7'd56;
    hw_beats  = 10'd384;
  endtask

  // A recovery keeps the slot of an answered device write. A second device
  // address reaches the ingress head in the cycle of the next discard, and
  // it must be dropped with the epoch rather than compared with the slot.
  task automatic test_ni_aw_at_discard();
    int b_before;
    do_commit();
    write_device(4, DEVICE_BASE + 'h240, 3, 1);
    wait_quiet();
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
    do_discard();
    do_commit();
    device_open = 0;

    // Drain rises a cycle after the discard, so only the discard keeps the
    // address out of the slot.
    b_before = b_count;
    @(negedge clk);
    aw_credits--;
    aw_valid = 1'b1;
    aw = make_fwd(make_ax(4, DEVICE_BASE + 'h280, 1, 3, AXI_BURST_INCR));
    @(negedge clk);
    aw_valid = 1'b0;
    discard  = 1'b1;
    if (!u_dut.u_ni.i_aw_valid) fail("device address not at the head in the discard cycle");
    @(negedge clk);
    discard = 1'b0;
    drain   = 1'b1;
    write_queue = {};
    logical = committed;
    writes_out.delete();
    b_expect.delete();
    reads_out.delete();
    while (!drained) @(negedge clk);
    repeat (4) @(negedge clk);
    drain = 1'b0;
    @(negedge clk);
    if (replay_count != 0) fail("address dropped by the discard was compared with the slot");
    if (b_count != b_before) fail("B given for a dropped device write");
    if (aw_credits != CBUF_AW_CREDITS) fail("AW credit of the dropped address not returned");

    // The repeat is still answered from the slot
    do_commit();
    write_device(4, DEVICE_BASE + 'h240, 3, 1);
    wait_quiet();
    repeat (sys_latency + sys_jitter + 8) @(posedge clk);
    if (device_writes != 1) fail($sformatf("%0d device writes, expected 1", device_writes));
    if (replay_count != 0) fail("identical repeat reported as a replay mismatch");
    device_open = 1;
    do_commit();
    wait_empty();
    check_memory();
  endtask

  // The core stalls R until the output queue is full, then takes one beat,
  // and the discard lands in the cycle in which the next beat is issued.
  task automatic test_r_at_discard();
    int beats_before;
    sys_latency   = 4;
    sys_jitter    = 0;
    sys_stall_pct = 0;
    r_ready       = 1'b0;
    read_at(2, 'hE400, 15, 3, AXI_BURST_INCR);
    repeat (60) @(negedge clk);
    if (!r_valid) fail("no R beat waiting");
    r_ready = 1'b1;
    @(negedge clk);
    r_ready = 1'b0;
    if (r_beats != 1) fail($sformatf("%0d R beats taken before the discard, expected 1", r_beats));
    if (!u_dut.u_read.out_issue) fail("no R beat due to leave in the discard cycle");
    beats_before = r_beats;
    do_discard();
    r_ready = 1'b1;
    repeat (20) @(negedge clk);
    if (r_beats != beats_before) begin
      fail($sformatf("%0d R beats after the discard", r_beats - beats_before));
    end
    if (ar_credits != CBUF_AR_CREDITS) fail("read credit of the dropped read not returned");

    read_at(2, 'hE400, 3, 3, AXI_BURST_INCR);
    wait_reads();
    if (r_beats != beats_before + 4) fail("read after the discard not answered");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    aw_valid = 0;
    w_valid = 0;
    ar_valid = 0;
    aw = '0;
    w_beat = '0;
    ar = '0;
    b_ready = 1;
    r_ready = 1;
    commit = 0;
    discard = 0;
    drain = 0;
    hw_bursts = 7'd56;
    hw_beats = 10'd384;
    admit = 2'b11;
    failstop = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "held_until_commit";
    if ($value$plusargs("salt=%d", salt)) void'($urandom(salt));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    fork
      begin
        case (test_name)
          "held_until_commit":      test_held_until_commit();
          "release_order":          test_release_order();
          "discard":                test_discard();
          "read_partial_overlap":   test_read_partial_overlap();
          "narrow_wrap":            test_narrow_wrap();
          "narrow_wrap_small":      test_narrow_wrap_small();
          "reads_8_outstanding":    test_reads_8_outstanding();
          "pin_before_merge":       test_pin_before_merge();
          "discard_during_merge":   test_discard_during_merge();
          "later_write_not_merged": test_later_write_not_merged();
          "bit_flips":              test_bit_flips();
          "desc_single_flips":      test_desc_single_flips();
          "desc_double_flips":      test_desc_double_flips();
          "desc_encoder_stuck":     test_desc_encoder_stuck();
          "desc_decoder_stuck":     test_desc_decoder_stuck();
          "desc_aw_fault":          test_desc_aw_fault();
          "desc_attr_double_b":     test_desc_attr_double_b();
          "slverr":                 test_slverr();
          "fence_failstop":         test_fence_failstop();
          "full_buffer":            test_full_buffer();
          "throughput":             test_throughput();
          "random":                 test_random();
          "ni_b_order":             test_ni_b_order();
          "ni_replay_write":        test_ni_replay_write();
          "ni_replay_differs":      test_ni_replay_differs();
          "ni_read_drain":          test_ni_read_drain();
          "ni_full_buffer":         test_ni_full_buffer();
          "ni_slot_flip":           test_ni_slot_flip();
          "ni_slot_double":         test_ni_slot_double();
          "ni_repeat_length":       test_ni_repeat_length();
          "ni_slot_flip_write":     test_ni_slot_flip_write();
          "ni_write_cut":           test_ni_write_cut();
          "ni_aw_at_discard":       test_ni_aw_at_discard();
          "r_at_discard":           test_r_at_discard();
          "merge_beats_one_word":   test_merge_beats_one_word();
          "merge_two_bursts_one_word": test_merge_two_bursts_one_word();
          "merge_then_return":      test_merge_then_return();
          "merge_skip_beats":       test_merge_skip_beats();
          "ring_strobe_flip":       test_ring_strobe_flip();
          "ni_slot_strobe_flip":    test_ni_slot_strobe_flip();
          "ni_desc_single":         test_ni_desc_single();
          "ni_desc_double":         test_ni_desc_double();
          "free_during_compare":    test_free_during_compare();
          "read_behind_stalled_ar": test_read_behind_stalled_ar();
          "read_behind_full_buffer": test_read_behind_full_buffer();
          "hw_mark_zero":           test_hw_mark_zero();
          "exclusive_as_normal":    test_exclusive_as_normal();
          "failstop_presented_beat": test_failstop_presented_beat();
          "ni_failstop_presented_beat": test_ni_failstop_presented_beat();
          default:                  fail("unknown test");
        endcase
      end
      begin
        repeat (400000) @(posedge clk);
        fail("timeout");
      end
    join_any

    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule

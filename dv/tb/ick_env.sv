// =============================================================================
// ick_env.sv : traffic sources, MAC and APB models, environment
// =============================================================================

// -----------------------------------------------------------------------------
// 25GbE wire time in core cycles
// -----------------------------------------------------------------------------
localparam int LINE_MBPS        = 25000;
localparam int CORE_MHZ         = 400;
localparam int CELL_BYTES       = 256;
localparam int MIN_FRAME_BYTES  = 64;
localparam int WIRE_EXTRA_BYTES = 20;

function automatic real wire_cycles(int bytes);
  return real'(8 * bytes) * CORE_MHZ / LINE_MBPS;
endfunction

// shortest frame that fills len cells
function automatic int frame_bytes(int len);
  return (len <= 1) ? MIN_FRAME_BYTES : (len - 1) * CELL_BYTES + 1;
endfunction

// -----------------------------------------------------------------------------
// Traffic source knobs and per-port state
// -----------------------------------------------------------------------------
typedef enum int {T_OFF, T_SATURATE, T_BERNOULLI, T_ONOFF} ick_traffic_mode_t;

typedef class ick_env;

class ick_traffic;
  ick_traffic_mode_t mode;
  real       load;
  real       frame_cycles;
  real       cell_cycles;
  real       burst_cells;
  bit [15:0] src_mask;
  bit [15:0] dst_mask;
  bit [7:0]  class_mask;
  int        len_min;
  int        len_max;
  real       mcast_prob;
  int        mcast_min;
  int        mcast_max;
  int        hot_ports;
  real       hot_frac;
  bit        prio_is_class;
  bit [7:0]  prio_mask;
  int        lane_mode;
  int        targets [$];
  real       target_load [$];
  real       same_queue_prob;
  int        max_backlog;
  bit        line_rate;
  bit        last_longest;
  ick_env    env;

  real       next_time [NP];
  bit        on        [NP];
  ick_pkt    burst     [NP];
  ick_pkt    last;

  function new();
    mode            = T_OFF;
    load            = 1.0;
    frame_cycles    = wire_cycles(MIN_FRAME_BYTES + WIRE_EXTRA_BYTES);
    cell_cycles     = wire_cycles(CELL_BYTES);
    burst_cells     = 100.0;
    src_mask        = all_ports();
    dst_mask        = all_ports();
    class_mask      = all_classes();
    len_min         = 1;
    len_max         = 1;
    mcast_prob      = 0.0;
    mcast_min       = 2;
    mcast_max       = 4;
    hot_ports       = 0;
    hot_frac        = 0.5;
    prio_is_class   = 1;
    prio_mask       = all_classes();
    lane_mode       = 0;
    same_queue_prob = 0.0;
    max_backlog     = 8;
    line_rate       = 0;
    last_longest    = 0;
    foreach (next_time[s]) begin
      next_time[s] = 0;
      on[s]        = 0;
    end
  endfunction

  static function real urand();
    return real'($urandom) / 4294967296.0;
  endfunction

  static function int pick(bit [15:0] mask);
    int n = popcount16(mask);
    int k;
    if (n == 0) return 0;
    k = $urandom_range(n - 1);
    for (int i = 0; i < 16; i++)
      if (mask[i]) begin
        if (k == 0) return i;
        k--;
      end
    return 0;
  endfunction

  function ick_pkt make(int src);
    ick_pkt packet;
    int port;
    int cls;
    bit [15:0] dest;
    bit [15:0] ports = dst_mask & all_ports();

    if (last != null && urand() < same_queue_prob) begin
      packet = new(last.len, last.dest, last.cls, src, last.prio);
      return packet;
    end

    if (mode == T_ONOFF && burst[src] != null) begin
      packet = new($urandom_range(len_max, len_min), burst[src].dest, burst[src].cls, src, burst[src].prio);
      return packet;
    end

    if (targets.size() > 0) begin
      int q = targets[$urandom_range(targets.size() - 1)];
      if (hot_ports > 0 && urand() < hot_frac)
        do q = targets[$urandom_range(targets.size() - 1)]; while (q / num_classes >= hot_ports);
      port = q / num_classes;
      cls  = q % num_classes;
    end else begin
      if (hot_ports > 0 && urand() < hot_frac)
        port = $urandom_range(((hot_ports < num_ports) ? hot_ports : num_ports) - 1);
      else
        port = pick(ports);
      cls = pick({8'h00, class_mask & all_classes()});
    end

    dest = 16'h1 << port;
    if (mcast_prob > 0.0 && urand() < mcast_prob) begin
      int size = $urandom_range(mcast_max, mcast_min);
      if (size > popcount16(ports)) size = popcount16(ports);
      while (popcount16(dest) < size) dest[pick(ports)] = 1;
    end

    packet = new($urandom_range(len_max, len_min), dest, cls, src,
             prio_is_class ? cls : pick({8'h00, prio_mask & all_classes()}));
    last = packet;
    return packet;
  endfunction

  function int lane_of(int src);
    case (lane_mode)
      1:       return 0;
      2:       return 1;
      3:       return $urandom_range(1);
      default: return src % 2;
    endcase
  endfunction

  function real packet_time(int len);
    real t = len * cell_cycles;
    if (line_rate) return wire_cycles(frame_bytes(len) + WIRE_EXTRA_BYTES);
    return (t > frame_cycles) ? t : frame_cycles;
  endfunction

  // A worst-case lossless port makes its last frame before it reacts to pause
  // a longest one, so the cells sent during the response are the most possible.
  function void stretch_last(longint cycle, int src, ick_pkt packet);
    longint next_start = longint'($ceil(next_time[src] + packet_time(packet.len)));
    bit [127:0] seen;
    if (!last_longest || env == null || next_start - env.pause_delay > cycle) return;
    seen = env.pause_seen(next_start);
    if (seen[group_of(src, packet.prio)]) packet.len = MAX_LEN;
  endfunction

  function real source_load(int src);
    if (target_load.size() > src) return target_load[src];
    return load;
  endfunction

  // One cycle of the ingress ports. Paused priorities start no new packet.
  function void step(longint cycle, bit [127:0] paused, ref ick_pkt fifo [2][$]);
    if (mode == T_OFF) return;

    if (mode == T_SATURATE) begin
      for (int i = 0; i < 2; i++)
        while (fifo[i].size() < 3) begin
          int src = pick(src_mask & all_ports());
          ick_pkt packet = make(src);
          if (paused[group_of(src, packet.prio)]) break;
          fifo[i].push_back(packet);
        end
      return;
    end

    for (int src = 0; src < num_ports; src++) begin
      ick_pkt packet;
      int lane;
      real offered = source_load(src);
      if (!src_mask[src] || real'(cycle) < next_time[src]) continue;
      if (next_time[src] == 0) next_time[src] = real'(cycle) + urand() * frame_cycles;
      if (real'(cycle) < next_time[src]) continue;

      if (mode == T_ONOFF && !on[src]) begin
        real mean_on  = burst_cells * cell_cycles;
        real mean_off = mean_on * (1.0 - offered) / ((offered > 0.001) ? offered : 0.001);
        if (urand() < frame_cycles / (mean_off + frame_cycles)) begin
          // The old template is dropped first, so that make draws a new queue
          on[src]    = 1;
          burst[src] = null;
          burst[src] = make(src);
        end
        next_time[src] += frame_cycles;
        continue;
      end
      if (mode == T_BERNOULLI && urand() >= offered) begin
        next_time[src] += frame_cycles;
        continue;
      end

      // An ingress port holds its frame while the lane is backed up
      lane = lane_of(src);
      if (fifo[lane].size() >= max_backlog) begin
        next_time[src] += 1.0;
        continue;
      end

      packet = make(src);
      if (paused[group_of(src, packet.prio)]) begin
        next_time[src] += frame_cycles;
        continue;
      end
      stretch_last(cycle, src, packet);
      fifo[lane].push_back(packet);
      next_time[src] += packet_time(packet.len);
      if (mode == T_ONOFF && urand() < real'(packet.len) / burst_cells) on[src] = 0;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// APB4 master on pclk
// -----------------------------------------------------------------------------
class ick_apb;
  virtual ick_tm_if vif;
  ick_tm_model      model;
  bit               expect_error;
  int               timeout;
  longint           setup_cycle;

  function new(virtual ick_tm_if vif, ick_tm_model model);
    this.vif   = vif;
    this.model = model;
    timeout    = 20000;
  endfunction

  task idle();
    vif.psel    <= 0;
    vif.penable <= 0;
    vif.pwrite  <= 0;
    vif.paddr   <= 0;
    vif.pwdata  <= 0;
    vif.pstrb   <= 0;
    vif.pprot   <= 0;
  endtask

  // Raw transfer. Returns 0 when presetn fell during it.
  // An immediate transfer starts on the edge the caller has just waited for
  task transfer(bit write, int addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit err, output bit done, input bit immediate = 0);
    int waited = 0;
    done  = 0;
    rdata = 0;
    err   = 0;
    if (!immediate) @(posedge vif.pclk);
    setup_cycle = model.cycle + 1;
    vif.psel    <= 1;
    vif.penable <= 0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= wdata;
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= $urandom_range(7);
    @(posedge vif.pclk);
    vif.penable <= 1;
    forever begin
      @(posedge vif.pclk);
      if (!vif.presetn) begin
        idle();
        return;
      end
      if (vif.pready) break;
      if (++waited > timeout) $fatal(1, "[apb] no PREADY at %04h", addr);
    end
    rdata = vif.prdata;
    err   = vif.pslverr;
    done  = 1;
    idle();
  endtask

  task read(int addr, output bit [31:0] data, input bit check = 1, input bit immediate = 0);
    bit err;
    bit done;
    bit [31:0] want;
    bit dynamic;
    bit mapped;
    transfer(0, addr, 0, 0, data, err, done, immediate);
    if (!done) return;
    mapped = model.predict(addr, want, dynamic);
    if (err != !mapped && !expect_error)
      model.fail($sformatf("read %04h PSLVERR %0d, expected %0d", addr, err, !mapped));
    if (expect_error && !err)
      model.fail($sformatf("read %04h completed without PSLVERR during reset or initialization", addr));
    if (err && data != 0)
      model.fail($sformatf("read %04h with PSLVERR returned %08h", addr, data));
    if (mapped && !err && check && !dynamic && data != want)
      model.fail($sformatf("read %04h = %08h, expected %08h", addr, data, want));
  endtask

  // Compares a register that changes with traffic, to be used while idle
  task read_check(int addr);
    bit [31:0] data;
    bit [31:0] want;
    bit dynamic;
    read(addr, data);
    void'(model.predict(addr, want, dynamic));
    if (data != want) model.fail($sformatf("read %04h = %0d, expected %0d", addr, data, want));
  endtask

  // PAUSE_STATE follows m_pause from cycle to cycle, so the read is compared
  // with the model over the core cycles from its setup phase to its completion
  task read_pause(int word);
    bit [31:0] data;
    bit err;
    bit done;
    transfer(0, R_PAUSE_STATE + 4 * word, 0, 0, data, err, done);
    if (!done) return;
    if (err)
      model.fail($sformatf("read of PAUSE_STATE[%0d] completed with PSLVERR", word));
    else
      model.check_pause_read(word, data, setup_cycle, model.cycle + 1);
  endtask

  task write(int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    bit done;
    bit [31:0] rdata;
    bit [31:0] want;
    bit dynamic;
    bit mapped = model.predict(addr, want, dynamic);
    longint changes = model.commit_changes;
    ick_cfg prior = model.active.copy();
    bit fits = model.commit_fits();

    transfer(1, addr, data, strb, rdata, err, done);
    if (!done) return;
    if (expect_error) begin
      if (!err) model.fail($sformatf("write %04h completed without PSLVERR during reset or initialization", addr));
      return;
    end
    if (err != !mapped)
      model.fail($sformatf("write %04h PSLVERR %0d, expected %0d", addr, err, !mapped));
    if (err) return;
    if (model.write(addr, data, strb)) begin
      repeat (3) @(posedge vif.clk);
      if (fits) begin
        if (!model.active.same(model.shadow))
          model.fail("accepted commit did not reach the active set");
      end else begin
        if (model.commit_changes != changes) begin
          model.fail("refused commit changed the active set");
          model.active = prior;
        end
        model.commit_refused = 1;
        model.cov.hit("commit_refused");
      end
    end
  endtask

  task commit();
    write(R_CONTROL, 1);
  endtask
endclass

// -----------------------------------------------------------------------------
// Environment: one process per core cycle samples, checks and drives
// -----------------------------------------------------------------------------
class ick_env;
  virtual ick_tm_if vif;
  ick_sizes    sizes;
  ick_tm_model model;
  ick_traffic  traffic;
  ick_traffic  extra [$];
  ick_apb      apb;

  ick_pkt     fifo             [2][$];
  ick_pkt     current          [2];
  int         gap              [2];
  real        gap_prob         [2];
  real        grant_ready_prob [2];
  int         tag_next;

  int         mac_slots        [NP];
  int         mac_held         [NP];
  int         mac_owed         [NP];
  int         mac_period       [NP];
  int         extra_credit     [NP];
  bit [15:0]  credit_hold;
  bit         credit_manual;

  bit [127:0] pause_history    [1024];
  int         pause_delay;

  longint     cycle;
  longint     enq_busy         [2];
  longint     deq_busy         [2];
  longint     window_cycles;
  bit         measuring;
  longint     handshakes;
  int         mac_errors;

  function new(virtual ick_tm_if vif, int num_cells, int desc_per_pool);
    this.vif    = vif;
    sizes       = new(num_cells, desc_per_pool);
    model       = new(sizes);
    traffic     = new();
    apb         = new(vif, model);
    pause_delay = PAUSE_D;
    for (int i = 0; i < 2; i++) begin
      gap_prob[i]         = 0.0;
      grant_ready_prob[i] = 1.0;
      gap[i]              = 0;
    end
    foreach (mac_slots[p]) begin
      mac_slots[p]    = 32;
      mac_held[p]     = 0;
      mac_owed[p]     = 0;
      mac_period[p]   = 1;
      extra_credit[p] = 0;
    end
    credit_hold   = 0;
    credit_manual = 0;
    foreach (pause_history[i]) pause_history[i] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------
  task init_pins();
    vif.rst_n       <= 0;
    vif.presetn     <= 0;
    vif.enq_valid   <= 0;
    vif.enq_tag     <= '0;
    vif.enq_length  <= '0;
    vif.enq_dest    <= '0;
    vif.enq_class   <= '0;
    vif.enq_src_port<= '0;
    vif.enq_src_prio<= '0;
    vif.grant_ready <= 2'b11;
    vif.credit      <= 0;
    apb.idle();
  endtask

  task core_reset(int cycles = 8);
    vif.rst_n <= 0;
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1;
  endtask

  task apb_reset(int cycles = 5);
    @(posedge vif.pclk);
    vif.presetn <= 0;
    repeat (cycles) @(posedge vif.pclk);
    vif.presetn <= 1;
  endtask

  task wait_init();
    int n = 0;
    while (vif.init_done !== 1'b1 || vif.rst_n !== 1'b1) begin
      @(posedge vif.clk);
      if (++n > sizes.num_cells + 1000) $fatal(1, "initialization did not end");
    end
    repeat (2) @(posedge vif.clk);
  endtask

  task start();
    init_pins();
    fork
      run();
    join_none
    fork
      begin
        repeat (6) @(posedge vif.pclk);
        vif.presetn <= 1;
      end
    join_none
    core_reset();
    wait_init();
  endtask

  task cycles(int n);
    repeat (n) @(posedge vif.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle loop
  // ---------------------------------------------------------------------------
  task run();
    ick_sample s;
    forever begin
      @(posedge vif.clk);
      cycle++;
      s = sample();
      model.step(s);
      statistics(s);
      drive(s);
    end
  endtask

  function ick_sample sample();
    ick_sample s = new();
    s.cycle       = cycle;
    s.rst_n       = vif.rst_n;
    s.init_done   = vif.init_done;
    s.cfg_changed = vif.cfg_changed;
    s.enq_valid   = vif.enq_valid;
    s.enq_ready   = vif.enq_ready;
    s.dec_valid   = vif.dec_valid;
    s.grant_valid = vif.grant_valid;
    s.grant_ready = vif.grant_ready;
    s.grant_first = vif.grant_first;
    s.grant_last  = vif.grant_last;
    s.deq_valid   = vif.deq_valid;
    s.deq_sop     = vif.deq_sop;
    s.deq_eop     = vif.deq_eop;
    s.credit      = vif.credit;
    s.pause       = vif.pause;
    for (int i = 0; i < 2; i++) begin
      s.enq_tag[i]    = vif.enq_tag[i];
      s.enq_length[i] = vif.enq_length[i];
      s.enq_dest[i]   = vif.enq_dest[i];
      s.enq_class[i]  = vif.enq_class[i];
      s.enq_src[i]    = vif.enq_src_port[i];
      s.enq_prio[i]   = vif.enq_src_prio[i];
      s.dec_tag[i]    = vif.dec_tag[i];
      s.dec_admit[i]  = vif.dec_admit[i];
      s.dec_cause[i]  = vif.dec_cause[i];
      s.grant_tag[i]  = vif.grant_tag[i];
      s.grant_cell[i] = vif.grant_cell[i];
      s.deq_port[i]   = vif.deq_port[i];
      s.deq_class[i]  = vif.deq_class[i];
      s.deq_cell[i]   = vif.deq_cell[i];
    end
    for (int q = 0; q < num_queues; q++) s.obs_queue[q] = vif.obs_queue_count[q];
    for (int g = 0; g < num_groups; g++) begin
      s.obs_gs[g] = vif.obs_group_shared[g];
      s.obs_gh[g] = vif.obs_group_headroom[g];
    end
    s.obs_buf  = vif.obs_buffer_used;
    s.obs_sh   = vif.obs_shared_used;
    s.obs_hr   = vif.obs_headroom_used;
    s.obs_desc = vif.obs_desc_used;
    s.obs_free = vif.obs_free_cells;
    return s;
  endfunction

  function void statistics(ick_sample s);
    for (int i = 0; i < 2; i++)
      if (s.enq_valid[i] && s.enq_ready[i]) handshakes++;
    if (!measuring) return;
    window_cycles++;
    for (int i = 0; i < 2; i++) begin
      if (s.enq_valid[i] && s.enq_ready[i]) enq_busy[i]++;
      if (s.deq_valid[i]) deq_busy[i]++;
    end
  endfunction

  function void measure(bit on);
    if (on) begin
      window_cycles = 0;
      enq_busy = '{0, 0};
      deq_busy = '{0, 0};
    end
    measuring = on;
  endfunction

  function real percent(longint n);
    return (window_cycles == 0) ? 0.0 : 100.0 * real'(n) / real'(window_cycles);
  endfunction

  // ---------------------------------------------------------------------------
  // Next-cycle inputs
  // ---------------------------------------------------------------------------
  // Pause as a port that reacts after pause_delay sees it in cycle at
  function bit [127:0] pause_seen(longint at);
    return (at > pause_delay) ? pause_history[(at - pause_delay) % 1024] : '0;
  endfunction

  function void drive(ick_sample s);
    bit [15:0] credit = 0;
    bit [127:0] paused;

    pause_history[cycle % 1024] = s.pause;
    paused = (cycle > pause_delay) ? pause_history[(cycle - pause_delay) % 1024] : '0;
    traffic.step(cycle, paused, fifo);
    foreach (extra[i]) extra[i].step(cycle, paused, fifo);

    for (int i = 0; i < 2; i++) begin
      if (s.enq_valid[i] && s.enq_ready[i]) current[i] = null;
      if (current[i] == null && fifo[i].size() > 0) begin
        if (gap[i] > 0)
          gap[i]--;
        else begin
          current[i] = fifo[i].pop_front();
          current[i].tag = tag_next[15:0];
          tag_next++;
          vif.lanes_drained <= 0;
          if (gap_prob[i] > 0.0 && ick_traffic::urand() < gap_prob[i]) gap[i] = $urandom_range(3, 1);
        end
      end
      vif.enq_valid[i] <= current[i] != null;
      if (current[i] != null) begin
        vif.enq_tag[i]      <= current[i].tag;
        vif.enq_length[i]   <= current[i].len;
        vif.enq_dest[i]     <= current[i].dest;
        vif.enq_class[i]    <= current[i].cls;
        vif.enq_src_port[i] <= current[i].src;
        vif.enq_src_prio[i] <= current[i].prio;
      end
      vif.grant_ready[i] <= grant_ready_prob[i] >= 1.0 || ick_traffic::urand() < grant_ready_prob[i];
    end

    // A test that drives s_credit itself around a reset sets credit_manual
    mac_step(s, credit);
    if (!credit_manual) vif.credit <= credit;
  endfunction

  // A MAC keeps the cells it holds across a core reset and returns one credit
  // per free slot once the core is ready for them.
  function void mac_step(ick_sample s, output bit [15:0] credit);
    credit = 0;
    for (int i = 0; i < 2; i++)
      if (s.deq_valid[i]) begin
        int p = s.deq_port[i];
        mac_held[p]++;
        if (mac_held[p] > mac_slots[p]) begin
          mac_errors++;
          model.fail($sformatf("MAC %0d overrun, %0d cells in %0d slots", p, mac_held[p], mac_slots[p]));
        end
      end
    for (int p = 0; p < num_ports; p++) begin
      if (!s.rst_n) begin
        mac_owed[p] = mac_slots[p] - mac_held[p];
        if (mac_owed[p] < 0) mac_owed[p] = 0;
      end
      if (mac_held[p] > 0 && mac_period[p] > 0 && cycle % mac_period[p] == 0) begin
        mac_held[p]--;
        mac_owed[p]++;
      end
      if (s.rst_n && s.init_done && extra_credit[p] > 0) begin
        credit[p] = 1;
        extra_credit[p]--;
      end else if (s.rst_n && s.init_done && !credit_hold[p] && mac_owed[p] > 0) begin
        credit[p] = 1;
        mac_owed[p]--;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  function void send(ick_pkt packet, int lane);
    fifo[lane].push_back(packet);
  endfunction

  task wait_sent();
    int n = 0;
    while (fifo[0].size() > 0 || fifo[1].size() > 0 || current[0] != null || current[1] != null) begin
      @(posedge vif.clk);
      if (++n > 1000000) $fatal(1, "enqueue lanes did not empty");
    end
  endtask

  // Stops the sources, returns every credit and waits for every admitted copy.
  task drain(int limit = 200000);
    int n = 0;
    traffic.mode = T_OFF;
    foreach (extra[i]) extra[i].mode = T_OFF;
    credit_hold  = 0;
    foreach (mac_period[p]) if (mac_period[p] == 0) mac_period[p] = 1;
    wait_sent();
    vif.lanes_drained <= 1;

    while (!block_empty()) begin
      @(posedge vif.clk);
      if (++n > limit) begin
        model.fail($sformatf("drain did not finish, %0d copies waiting", model.copies_waiting()));
        break;
      end
    end
    model.check_drained();
  endtask

  // Empty lanes, an idle model and every cell free
  function bit block_empty();
    return model.idle() && model.visible.free_cells == sizes.num_cells;
  endfunction

  task write(int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    apb.write(addr, data, strb);
  endtask

  task commit();
    apb.commit();
  endtask
endclass

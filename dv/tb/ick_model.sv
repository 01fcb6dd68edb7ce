// =============================================================================
// ick_model.sv : transaction-level reference model of ick_tm
// =============================================================================

// -----------------------------------------------------------------------------
// One core cycle as seen on the pins and probes
// -----------------------------------------------------------------------------
class ick_sample;
  longint    cycle;
  bit        rst_n;
  bit        init_done;
  bit        cfg_changed;

  bit [1:0]  enq_valid;
  bit [1:0]  enq_ready;
  bit [15:0] enq_tag    [2];
  int        enq_length [2];
  bit [15:0] enq_dest   [2];
  int        enq_class  [2];
  int        enq_src    [2];
  int        enq_prio   [2];

  bit [1:0]  dec_valid;
  bit [15:0] dec_tag    [2];
  bit [15:0] dec_admit  [2];
  bit [63:0] dec_cause  [2];

  bit [1:0]  grant_valid;
  bit [1:0]  grant_ready;
  bit [15:0] grant_tag  [2];
  int        grant_cell [2];
  bit [1:0]  grant_first;
  bit [1:0]  grant_last;

  bit [1:0]  deq_valid;
  int        deq_port   [2];
  int        deq_class  [2];
  int        deq_cell   [2];
  bit [1:0]  deq_sop;
  bit [1:0]  deq_eop;

  bit [15:0]  credit;
  bit [127:0] pause;

  int obs_queue [NQ];
  int obs_gs    [NG];
  int obs_gh    [NG];
  int obs_buf;
  int obs_sh;
  int obs_hr;
  int obs_desc;
  int obs_free;
endclass

// -----------------------------------------------------------------------------
// Cover points of the test plan, as hit counters
// -----------------------------------------------------------------------------
class ick_cover;
  string  names [$];
  longint hits  [string];

  function new();
    string fixed [] = '{
        "lanes_same_queue", "lane0_partial_shared_queue",
        "drop_invalid", "drop_buffer", "drop_desc", "drop_ingress", "drop_headroom", "drop_queue",
        "drop_shared", "drop_lane",
        "policy_sharing", "policy_partition", "policy_max_length", "policy_min_alloc",
        "policy_dynamic", "policy_reserved",
        "alpha_0", "alpha_1", "alpha_2", "alpha_3", "alpha_4", "alpha_5", "alpha_6", "alpha_7",
        "mcast_release_regrant", "last_pointer_both_lanes", "lowered_threshold_above",
        "xon_with_dequeue", "reset_all_queues_busy", "same_cell_both_lanes",
        "pause_on_group", "pause_on_shared", "pause_on_desc",
        "pause_off_group", "pause_off_shared", "pause_off_desc", "lossy_lane_yield",
        "commit_refused", "core_reset_mid_traffic", "enq_first_ready_cycle",
        "apb_reset_mid_traffic", "apb_first_cycle_access", "pause_state_set", "pause_state_moving"};
    foreach (fixed[i]) begin
      names.push_back(fixed[i]);
      hits[fixed[i]] = 0;
    end
  endfunction

  // Reached only in a unit testbench, because admission on BUF keeps a free
  // pointer for every admitted cell at the top level
  function bit unit_only(string name);
    return name == "last_pointer_both_lanes";
  endfunction

  function void hit(string name);
    if (!hits.exists(name)) $fatal(1, "[cover] no cover point %s", name);
    hits[name]++;
  endfunction

  // The suite check reads these lines back from every log
  function void report();
    $display("[cover] table begin");
    foreach (names[i]) begin
      string label = names[i];
      while (label.len() < 28) label = {label, " "};
      $display("[cover] %s %0d", label, hits[names[i]]);
    end
    $display("[cover] table end");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Admission counters of section 5.1
// -----------------------------------------------------------------------------
class ick_counters;
  int q    [NQ];
  int gs   [NG];
  int gh   [NG];
  int buf_used;
  int sh;
  int hr;
  int desc;
  int free_cells;

  function void clear(int num_cells);
    foreach (q[i])  q[i]  = 0;
    foreach (gs[i]) gs[i] = 0;
    foreach (gh[i]) gh[i] = 0;
    buf_used   = 0;
    sh         = 0;
    hr         = 0;
    desc       = 0;
    free_cells = num_cells;
  endfunction
endclass

// -----------------------------------------------------------------------------
// A counter change that becomes visible on the probes in a later cycle
// -----------------------------------------------------------------------------
typedef struct {
  int queue;
  int queue_cells;
  int group;
  int buffer;
  int shared;
  int headroom;
  int group_shared;
  int group_headroom;
  int descs;
  int free_cells;
} ick_delta_t;

class ick_tm_model;
  localparam int LOSSY_SLOTS = 8;
  localparam int PAUSE_LOG   = 256;
  localparam int NUM_LEVELS  = 8;

  ick_sizes    sizes;
  ick_cfg      shadow;
  ick_cfg      active;
  ick_counters counts;
  ick_counters visible;

  // ---------------------------------------------------------------------------
  // Direct registers, flags and statistics
  // ---------------------------------------------------------------------------
  int        credit_limit [NP];
  int        level        [NQ];
  int        quantum      [NQ];
  bit        commit_refused;
  bit        invalid_seen;
  bit [15:0] credit_flag;
  longint    invalid_count;
  longint    drop_count [NQ][C_LANE + 1];
  int        mark_buf;
  int        mark_sh;
  int        mark_hr;
  int        mark_desc;
  int        mark_queue [NQ];
  int        mark_group [NG];

  longint    admit_pkts  [NQ];
  longint    lossless_drops;
  longint    decisions;
  longint    dequeued_cells;
  longint    port_cells  [NP];
  longint    lane_grants [2];
  longint    fast_reuse;
  longint    reuse_gap;
  longint    xon_events;
  longint    grant_gap_count;
  int        last_cell   [NP];
  bit        record;
  ick_pkt    history     [$];
  ick_cover  cov;

  // ---------------------------------------------------------------------------
  // Corner and review events
  // ---------------------------------------------------------------------------
  longint     mcast_regrant_first;
  longint     last_pointer_waits;
  longint     lowered_above;
  longint     lowered_drops;
  bit         lowered_queue    [NQ];
  longint     xon_on_release;
  longint     xon_on_release_charge;
  bit [127:0] landed_release;
  bit [127:0] landed_charge;
  longint     resets_all_queues_held;
  int         queues_held_at_reset;
  bit         stale_refcount   [int];
  bit         stale_regranted  [int];
  longint     stale_at_reset;
  longint     stale_regrants;
  longint     stale_releases;
  int         bank_free        [4];
  longint     bank_return_at   [$];
  int         bank_return_bank [$];
  longint     bank_turn_waits;
  longint     lane0_partial_cross;
  int         lane_descs       [2];
  longint     lane_over_pool;
  longint     desc_reserve_saves;
  int         overtaken_by     [int];
  longint     order_overtaken;
  ick_pkt     freed_pkt        [int];
  int         freed_idx        [int];
  longint     mcast_regrant_early;
  longint     min_admit_no_room;
  longint     headroom_charges;
  longint     desc_only_xoff;
  longint     single_cell_pairs;
  longint     one_cell_two_lanes;

  // ---------------------------------------------------------------------------
  // Packets, queues, cells and ports
  // ---------------------------------------------------------------------------
  ick_pkt    awaited          [2][$];
  ick_pkt    to_grant         [2][$];
  int        lane_slots       [2];
  longint    slot_drops       [2][$];
  bit        grant_held       [2];
  longint    lossy_yields;
  bit        grant_fired      [2];
  ick_pkt    queue            [NQ][$];
  ick_pkt    cell_pkt         [int];
  int        cell_deps        [int];
  longint    cell_free_at     [int];
  bit        cell_was_mcast   [int];
  bit        port_busy        [NP];
  ick_pkt    port_pkt         [NP];
  int        port_idx         [NP];
  int        port_queue       [NP];
  longint    queue_head_since [NQ];
  longint    port_done        [NP][$];
  int        credit           [NP];

  ick_delta_t pending [8][$];
  bit [127:0] xoff;
  bit [2:0]   xoff_cause [NG];
  bit [127:0] pause_expected;
  bit         pause_known;

  // m_pause expected in each recent cycle, for PAUSE_STATE reads
  bit [127:0] pause_log        [PAUSE_LOG];
  longint     pause_log_cycle  [PAUSE_LOG];
  longint     xon_dequeues;
  longint     xon_own_dequeues;
  longint     pause_reads;
  longint     pause_reads_set;
  longint     pause_reads_moving;

  bit        in_reset;
  bit        ready_seen;
  bit        presetn_last;
  ick_sample last;
  longint    reset_release;
  longint    commit_changes;
  longint    cycle;
  int        errors;
  int        max_errors;
  bit        check_counters;
  bit        check_priority;
  bit        check_grant_gaps;
  bit        verbose;
  int        priority_slack;

  function new(ick_sizes sizes);
    this.sizes     = sizes;
    max_errors     = 10;
    check_counters = 1;
    check_priority = 1;
    priority_slack = 64;
    verbose        = $test$plusargs("VERBOSE");
    cov            = new();
    counts         = new();
    visible        = new();
    foreach (pause_log_cycle[i]) pause_log_cycle[i] = -1;
    core_reset();
  endfunction

  function void fail(string msg);
    errors++;
    $error("[model] cycle %0d: %s", cycle, msg);
    if (errors >= max_errors) $fatal(1, "[model] too many errors");
  endfunction

  // ===========================================================================
  // Core reset
  // ===========================================================================
  function void core_reset();
    shadow = new(sizes.num_cells);
    active = new(sizes.num_cells);
    counts.clear(sizes.num_cells);
    visible.clear(sizes.num_cells);
    foreach (credit_limit[p]) credit_limit[p] = 32;
    foreach (level[q]) begin
      level[q]   = 0;
      quantum[q] = 64;
    end
    commit_refused = 0;
    invalid_seen   = 0;
    credit_flag    = 0;
    invalid_count  = 0;
    for (int q = 0; q < NQ; q++) for (int c = 0; c <= C_LANE; c++) drop_count[q][c] = 0;
    mark_buf  = 0;
    mark_sh   = 0;
    mark_hr   = 0;
    mark_desc = 0;
    foreach (mark_queue[q]) mark_queue[q] = 0;
    foreach (mark_group[g]) mark_group[g] = 0;
    for (int i = 0; i < 2; i++) begin
      awaited[i].delete();
      to_grant[i].delete();
      grant_fired[i] = 0;
      lane_slots[i]  = 0;
      slot_drops[i].delete();
      grant_held[i]  = 0;
    end
    foreach (queue[q]) queue[q].delete();
    cell_pkt.delete();
    cell_deps.delete();
    cell_free_at.delete();
    cell_was_mcast.delete();
    foreach (port_busy[p]) begin
      port_busy[p] = 0;
      credit[p]    = 0;
    end
    foreach (queue_head_since[q]) queue_head_since[q] = cycle;
    foreach (port_done[p]) port_done[p].delete();
    foreach (xoff_cause[g]) xoff_cause[g] = 0;
    foreach (pending[i]) pending[i].delete();
    foreach (bank_free[b]) bank_free[b] = sizes.num_cells / 4;
    bank_return_at.delete();
    bank_return_bank.delete();
    lane_descs = '{0, 0};
    overtaken_by.delete();
    freed_pkt.delete();
    freed_idx.delete();
    stale_regranted.delete();
    foreach (lowered_queue[q]) lowered_queue[q] = 0;
    xoff           = 0;
    pause_expected = 0;
    pause_known    = 0;
  endfunction

  // ===========================================================================
  // One cycle of observed activity
  // ===========================================================================
  // A commit that lands at the end of cycle w shows on the probes in w + 1 and
  // already applies to packets accepted in w, so each cycle is processed once
  // the next one has been sampled.
  function void step(ick_sample s);
    ick_sample cur = last;
    last = s;
    if (cur != null) process(cur, s.rst_n && s.cfg_changed);
  endfunction

  function void process(ick_sample s, bit commit_lands);
    cycle = s.cycle;

    // Outputs are registered, so the first cycle of a reset still shows the
    // state from before it.
    if (!s.rst_n) begin
      if (in_reset && (s.dec_valid || s.grant_valid || s.deq_valid)) fail("output valid during reset");
      if (in_reset && s.pause != 0) fail("pause during reset");
      if (in_reset && s.enq_ready != 0) fail("enqueue ready during reset");
      if (!in_reset) begin
        cover_reset();
        core_reset();
      end
      in_reset = 1;
      log_pause(cycle + 1, 0);
      return;
    end
    if (in_reset) begin
      in_reset      = 0;
      ready_seen    = 0;
      reset_release = cycle;
      core_reset();
    end

    // Credits count from the first cycle after rst_n rises
    if (!s.init_done) begin
      if (s.dec_valid || s.grant_valid || s.deq_valid) fail("output valid during initialization");
      if (s.pause != 0) fail("pause during initialization");
      if (s.enq_ready != 0) fail("enqueue ready during initialization");
      if (cycle - reset_release > sizes.init_bound)
        fail($sformatf("initialization still running %0d cycles after reset", cycle - reset_release));
      count_credits(s.credit, 0);
      log_pause(cycle + 1, 0);
      return;
    end

    if (!ready_seen && s.enq_ready != 0) begin
      ready_seen = 1;
      if (s.enq_valid & s.enq_ready) cov.hit("enq_first_ready_cycle");
    end

    apply_pending();
    if (check_counters) compare_counters(s);
    track_watermarks();
    check_pause(s);
    if (commit_lands) begin
      cover_lowered(shadow);
      active = shadow.copy();
      commit_changes++;
      if (verbose) $display("[model] commit lands at the end of cycle %0d", cycle);
    end
    credits_and_dequeues(s);
    grants(s);
    decisions_out(s);
    record_slots(s);
    accepts(s);
  endfunction

  // ===========================================================================
  // Delayed counter view
  // ===========================================================================
  function void post(longint at, ick_delta_t change);
    pending[at % 8].push_back(change);
  endfunction

  function ick_delta_t none();
    ick_delta_t change;
    change.queue          = -1;
    change.queue_cells    = 0;
    change.group          = -1;
    change.buffer         = 0;
    change.shared         = 0;
    change.headroom       = 0;
    change.group_shared   = 0;
    change.group_headroom = 0;
    change.descs          = 0;
    change.free_cells     = 0;
    return change;
  endfunction

  function void apply_pending();
    int slot = cycle % 8;
    landed_release = 0;
    landed_charge  = 0;
    for (int i = 0; i < pending[slot].size(); i++) begin
      ick_delta_t change = pending[slot][i];
      if (change.queue >= 0) visible.q[change.queue] += change.queue_cells;
      if (change.group >= 0) begin
        visible.gs[change.group] += change.group_shared;
        visible.gh[change.group] += change.group_headroom;
        if (change.group_shared < 0 || change.group_headroom < 0) landed_release[change.group] = 1;
        if (change.group_shared > 0 || change.group_headroom > 0) landed_charge[change.group] = 1;
      end
      visible.buf_used   += change.buffer;
      visible.sh         += change.shared;
      visible.hr         += change.headroom;
      visible.desc       += change.descs;
      visible.free_cells += change.free_cells;
    end
    pending[slot].delete();
  endfunction

  function void compare_counters(ick_sample s);
    string msg = "";
    for (int q = 0; q < num_queues; q++)
      if (s.obs_queue[q] != visible.q[q]) msg = {msg, $sformatf(" Q[%0d] %0d/%0d", q, s.obs_queue[q], visible.q[q])};
    for (int g = 0; g < num_groups; g++) begin
      if (s.obs_gs[g] != visible.gs[g]) msg = {msg, $sformatf(" GS[%0d] %0d/%0d", g, s.obs_gs[g], visible.gs[g])};
      if (s.obs_gh[g] != visible.gh[g]) msg = {msg, $sformatf(" GH[%0d] %0d/%0d", g, s.obs_gh[g], visible.gh[g])};
    end
    if (s.obs_buf  != visible.buf_used)   msg = {msg, $sformatf(" BUF %0d/%0d", s.obs_buf, visible.buf_used)};
    if (s.obs_sh   != visible.sh)         msg = {msg, $sformatf(" SH %0d/%0d", s.obs_sh, visible.sh)};
    if (s.obs_hr   != visible.hr)         msg = {msg, $sformatf(" HR %0d/%0d", s.obs_hr, visible.hr)};
    if (s.obs_desc != visible.desc)       msg = {msg, $sformatf(" DESC %0d/%0d", s.obs_desc, visible.desc)};
    if (s.obs_free != visible.free_cells) msg = {msg, $sformatf(" FREE %0d/%0d", s.obs_free, visible.free_cells)};
    if (msg != "") fail({"counter mismatch (seen/expected):", msg});
  endfunction

  function void track_watermarks();
    if (visible.buf_used > mark_buf) mark_buf = visible.buf_used;
    if (visible.sh > mark_sh) mark_sh = visible.sh;
    if (visible.hr > mark_hr) mark_hr = visible.hr;
    if (visible.desc > mark_desc) mark_desc = visible.desc;
    for (int q = 0; q < num_queues; q++) if (visible.q[q] > mark_queue[q]) mark_queue[q] = visible.q[q];
    for (int g = 0; g < num_groups; g++) if (visible.gs[g] + visible.gh[g] > mark_group[g]) mark_group[g] = visible.gs[g] + visible.gh[g];
  endfunction

  // ===========================================================================
  // Pause state, section 8.1
  // ===========================================================================
  function void check_pause(ick_sample s);
    int shfree = active.shared_size - visible.sh;
    int dfree  = sizes.usable_descs - visible.desc;

    if (pause_known && s.pause != pause_expected)
      fail($sformatf("pause %032h expected %032h", s.pause, pause_expected));

    for (int g = 0; g < num_groups; g++) begin
      int r     = g % num_classes;
      int total = visible.gs[g] + visible.gh[g];
      bit [2:0] on_cause = {dfree < active.desc_xoff_margin, shfree < active.shared_xoff_margin,
                            total >= active.xoff[r]};
      if (on_cause != 0) begin
        if (active.lossless[r]) cover_pause("pause_on", on_cause & ~xoff_cause[g]);
        if (active.lossless[r] && !xoff[g] && on_cause == 3'b100) desc_only_xoff++;
        xoff[g] = 1;
        xoff_cause[g] |= on_cause;
      end else if (total < active.xon[r] && shfree >= active.shared_xon_margin &&
                   dfree >= active.desc_xon_margin) begin
        if (xoff[g] && active.lossless[r]) begin
          xon_events++;
          if (landed_release[g]) xon_on_release++;
          if (landed_release[g] && landed_charge[g]) xon_on_release_charge++;
          cover_pause("pause_off", xoff_cause[g]);
          if (s.deq_valid != 0) begin
            cov.hit("xon_with_dequeue");
            xon_dequeues++;
            if (dequeues_group(s, g)) xon_own_dequeues++;
          end
        end
        xoff[g]       = 0;
        xoff_cause[g] = 0;
      end
      pause_expected[g] = active.lossless[r] & xoff[g];
    end
    pause_known = 1;
    log_pause(cycle + 1, pause_expected);
  endfunction

  function bit dequeues_group(ick_sample s, int g);
    for (int i = 0; i < 2; i++)
      if (s.deq_valid[i] && cell_pkt.exists(s.deq_cell[i]) && cell_pkt[s.deq_cell[i]].group == g) return 1;
    return 0;
  endfunction

  function void log_pause(longint at, bit [127:0] value);
    pause_log[at % PAUSE_LOG]       = value;
    pause_log_cycle[at % PAUSE_LOG] = at;
  endfunction

  // The crossing does not fix the core cycle in which a read samples the
  // pause vector, so a PAUSE_STATE word must equal m_pause in one of the
  // cycles from the read's start to its completion.
  function void check_pause_read(int word, bit [31:0] data, longint first, longint last);
    bit [31:0] allowed [$];
    bit        matched = 0;
    string     values  = "";

    if (last - first >= PAUSE_LOG) begin
      fail($sformatf("PAUSE_STATE[%0d] read spans %0d cycles", word, last - first + 1));
      return;
    end
    for (longint c = first; c <= last; c++) begin
      bit [127:0] value = pause_log[c % PAUSE_LOG];
      bit [31:0]  part  = value[32 * word +: 32];
      if (pause_log_cycle[c % PAUSE_LOG] != c) begin
        fail($sformatf("no pause prediction for cycle %0d", c));
        return;
      end
      if (!(part inside {allowed})) allowed.push_back(part);
      if (part == data) matched = 1;
    end

    pause_reads++;
    if (data != 0) pause_reads_set++;
    if (allowed.size() > 1) pause_reads_moving++;
    if (data != 0) cov.hit("pause_state_set");
    if (allowed.size() > 1 && matched) cov.hit("pause_state_moving");
    if (!matched) begin
      foreach (allowed[i]) values = {values, $sformatf(" %08h", allowed[i])};
      fail($sformatf("PAUSE_STATE[%0d] = %08h, expected one of%s (cycles %0d to %0d)", word, data, values,
                     first, last));
    end
  endfunction

  function void cover_pause(string prefix, bit [2:0] causes);
    if (causes[0]) cov.hit({prefix, "_group"});
    if (causes[1]) cov.hit({prefix, "_shared"});
    if (causes[2]) cov.hit({prefix, "_desc"});
  endfunction

  // ===========================================================================
  // Credits and dequeues
  // ===========================================================================
  function void credits_and_dequeues(ick_sample s);
    bit [15:0] sent = 0;

    if (s.deq_valid == 2'b11 && s.deq_port[0] == s.deq_port[1])
      fail($sformatf("both dequeue lanes carry port %0d", s.deq_port[0]));

    for (int i = 0; i < 2; i++)
      if (s.deq_valid[i]) begin
        if (credit[s.deq_port[i]] < 1)
          fail($sformatf("port %0d sent a cell without credit", s.deq_port[i]));
        sent[s.deq_port[i]] = 1;
      end

    count_credits(s.credit, sent);

    if (s.deq_valid == 2'b11) begin
      check_bank_rule(s);
      if (s.deq_cell[0] == s.deq_cell[1]) cov.hit("same_cell_both_lanes");
      if (s.deq_sop == 2'b11 && s.deq_eop == 2'b11) single_cell_pairs++;
    end

    for (int i = 0; i < 2; i++)
      if (s.deq_valid[i]) dequeue(s.deq_port[i], s.deq_class[i], s.deq_cell[i], s.deq_sop[i], s.deq_eop[i]);
  endfunction

  function void count_credits(bit [15:0] returned, bit [15:0] sent);
    for (int p = 0; p < num_ports; p++) begin
      int next = credit[p] + returned[p] - sent[p];
      if (next > credit_limit[p]) begin
        next = credit_limit[p];
        credit_flag[p] = 1;
      end
      credit[p] = next;
    end
  endfunction

  function void check_bank_rule(ick_sample s);
    int c0 = s.deq_cell[0];
    int c1 = s.deq_cell[1];
    if (c0 == c1 || c0 % 4 != c1 % 4) return;
    if (!cell_pkt.exists(c0) || !cell_pkt.exists(c1)) return;
    if (cell_pkt[c0].copies > 1 && cell_pkt[c1].copies > 1)
      fail($sformatf("multicast cells %0d and %0d of one bank dequeued together", c0, c1));
  endfunction

  function void dequeue(int p, int c, int ptr, bit sop, bit eop);
    int q = queue_of(p, c);
    ick_pkt packet;
    int idx;
    ick_delta_t change;

    if (p >= num_ports || c >= num_classes) begin
      fail($sformatf("dequeue on port %0d class %0d of a block with %0d ports and %0d classes", p, c,
                     num_ports, num_classes));
      return;
    end

    if (sop) begin
      if (port_busy[p]) begin
        fail($sformatf("port %0d starts a copy inside another", p));
        return;
      end
      if (queue[q].size() == 0) begin
        fail($sformatf("dequeue from queue %0d, which holds no packet", q));
        return;
      end
      packet = queue[q].pop_front();
      if (!packet.complete || packet.done_cycle >= cycle) begin
        fail($sformatf("queue %0d sends %s before its last grant", q, packet.show()));
        return;
      end
      strict_priority(p, q);
      port_busy[p]  = 1;
      port_pkt[p]   = packet;
      port_idx[p]   = 0;
      port_queue[p] = q;
    end else begin
      if (!port_busy[p]) begin
        fail($sformatf("port %0d cell %0d outside a packet copy", p, ptr));
        return;
      end
      if (port_queue[p] != q) begin
        fail($sformatf("port %0d switches from queue %0d to %0d inside a copy", p, port_queue[p], q));
        return;
      end
    end

    packet  = port_pkt[p];
    idx = port_idx[p];
    if (ptr != packet.cells[idx])
      fail($sformatf("port %0d cell %0d of %s is pointer %0d, granted %0d", p, idx, packet.show(), ptr, packet.cells[idx]));
    if (eop != (idx == packet.len - 1))
      fail($sformatf("port %0d eop %0d on cell %0d of %s", p, eop, idx, packet.show()));
    port_idx[p]++;
    dequeued_cells++;
    port_cells[p]++;
    last_cell[p] = ptr;

    counts.q[q]--;
    change = none();
    change.queue       = q;
    change.queue_cells = -1;
    ptr = packet.cells[idx];
    cell_deps[ptr]++;
    if (cell_deps[ptr] == packet.copies) begin
      counts.buf_used--;
      change.buffer     = -1;
      change.free_cells = 1;
      change.group      = packet.group;
      if (packet.headroom) begin
        counts.hr--;
        counts.gh[packet.group]--;
        change.headroom       = -1;
        change.group_headroom = -1;
      end else begin
        counts.sh--;
        counts.gs[packet.group]--;
        change.shared       = -1;
        change.group_shared = -1;
      end
      cell_pkt.delete(ptr);
      cell_deps.delete(ptr);
      cell_free_at[ptr]   = cycle + 3;
      cell_was_mcast[ptr] = packet.copies > 1;
      note_release(packet, idx, ptr);
    end
    if (idx == packet.len - 1) begin
      counts.desc--;
      change.descs = -1;
      lane_descs[packet.lane]--;
      port_busy[p]        = 0;
      queue_head_since[q] = cycle;
      packet.copies_left--;
      port_done[p].push_back(cycle);
      if (port_done[p].size() > 2) void'(port_done[p].pop_front());
    end
    post(cycle + 3, change);
  endfunction

  // A port picks a packet only once its engine has room, so the packet that
  // starts now was picked no earlier than the end of the copy two before it.
  // A lower-level head that was ready by then must have gone first. Readiness
  // itself is not visible, so a head counts as ready priority_slack cycles
  // after it was both complete and at the head of its queue.
  function void strict_priority(int p, int q);
    longint picked_after;
    if (!check_priority) return;
    picked_after = (port_done[p].size() == 2) ? port_done[p][0] : reset_release;
    for (int c = 0; c < num_classes; c++) begin
      int other = queue_of(p, c);
      ick_pkt head;
      longint ready_at;
      if (other == q || level[other] >= level[q] || queue[other].size() == 0) continue;
      head = queue[other][0];
      if (!head.complete) continue;
      ready_at = (head.done_cycle > queue_head_since[other]) ? head.done_cycle : queue_head_since[other];
      if (ready_at + priority_slack < picked_after)
        fail($sformatf("port %0d sends queue %0d at level %0d while queue %0d at level %0d waits since cycle %0d",
                       p, q, level[q], other, level[other], ready_at));
    end
  endfunction

  // ===========================================================================
  // Scheduling
  // ===========================================================================
  // Cells that a refill adds to a deficit. A quantum of 0 is used as 1.
  function int refill_cells(int quantum_field);
    return (quantum_field == 0) ? 1 : quantum_field;
  endfunction

  // Order in which port p sends the packets it holds, by the pick rule of the
  // scheduler over the levels and quanta now set. Every deficit starts at
  // zero and every level's pointer at class 0, as after a core reset, and a
  // queue that holds a packet counts as ready at every pick.
  function void port_order(int p, output ick_pkt order [$]);
    ick_pkt held    [NC][$];
    int     deficit [NC];
    int     pointer [NUM_LEVELS];
    int     left = 0;

    order.delete();
    for (int c = 0; c < num_classes; c++) begin
      held[c]    = queue[queue_of(p, c)];
      deficit[c] = 0;
      left      += held[c].size();
    end
    foreach (pointer[l]) pointer[l] = 0;

    while (left > 0) begin
      int lowest = NUM_LEVELS;
      int pick   = -1;

      // Lowest level with a packet
      for (int c = 0; c < num_classes; c++)
        if (held[c].size() > 0 && level[queue_of(p, c)] < lowest) lowest = level[queue_of(p, c)];

      // First eligible class at or after the pointer
      for (int k = 0; k < num_classes && pick < 0; k++) begin
        int c = (pointer[lowest] + k) % num_classes;
        if (held[c].size() > 0 && level[queue_of(p, c)] == lowest && deficit[c] > 0) pick = c;
      end

      // Refill step
      if (pick < 0) begin
        for (int c = 0; c < num_classes; c++)
          if (held[c].size() > 0 && level[queue_of(p, c)] == lowest)
            deficit[c] += refill_cells(quantum[queue_of(p, c)]);
        continue;
      end

      order.push_back(held[pick][0]);
      deficit[pick] -= held[pick][0].len;
      void'(held[pick].pop_front());
      left--;
      pointer[lowest] = (deficit[pick] > 0) ? pick : (pick + 1) % num_classes;
    end
  endfunction

  // ===========================================================================
  // Grants
  // ===========================================================================
  // A lane that has just handed over a pointer and has more admitted cells must
  // offer the next one at once while pointers are plentiful. Gaps are counted
  // and only the first few are printed, so that other faults stay visible.
  function void grant_gaps(ick_sample s);
    for (int i = 0; i < 2; i++) begin
      if (check_grant_gaps && grant_fired[i] && !s.grant_valid[i] && to_grant[i].size() > 0 &&
          to_grant[i][0].accept_cycle + LATENCY <= cycle && visible.free_cells >= 64) begin
        grant_gap_count++;
        if (grant_gap_count <= 3)
          $error("[model] cycle %0d: lane %0d leaves a gap in the grants of %s, accepted in cycle %0d, after %0d of its cells, %0d pointers free",
                 cycle, i, to_grant[i][0].show(), to_grant[i][0].accept_cycle, to_grant[i][0].cells.size(),
                 visible.free_cells);
      end
      grant_fired[i] = s.grant_valid[i] && s.grant_ready[i];
    end
  endfunction

  function bit due_grants(int lane);
    return to_grant[lane].size() > 0 && to_grant[lane][0].accept_cycle + LATENCY <= cycle;
  endfunction

  function void grants(ick_sample s);
    grant_gaps(s);
    note_grant_wait(s);
    if (s.obs_free == 1 && s.grant_valid != 0 && due_grants(0) && due_grants(1))
      cov.hit("last_pointer_both_lanes");
    for (int i = 0; i < 2; i++) begin
      ick_pkt packet;
      int ptr = s.grant_cell[i];
      int idx;
      ick_delta_t change;
      if (!(s.grant_valid[i] && s.grant_ready[i])) continue;
      if (to_grant[i].size() == 0) begin
        fail($sformatf("lane %0d grants pointer %0d with no admitted packet waiting", i, ptr));
        continue;
      end
      packet  = to_grant[i][0];
      idx = packet.cells.size();
      if (s.grant_tag[i] != packet.tag)
        fail($sformatf("lane %0d grant tag %0h, expected %s", i, s.grant_tag[i], packet.show()));
      if (cycle < packet.accept_cycle + LATENCY)
        fail($sformatf("lane %0d grant for %s before its decision", i, packet.show()));
      if (s.grant_first[i] != (idx == 0) || s.grant_last[i] != (idx == packet.len - 1))
        fail($sformatf("lane %0d grant %0d of %s first %0d last %0d", i, idx, packet.show(),
                       s.grant_first[i], s.grant_last[i]));
      if (ptr >= sizes.num_cells)
        fail($sformatf("lane %0d grants pointer %0d out of range", i, ptr));
      if (cell_pkt.exists(ptr))
        fail($sformatf("lane %0d grants pointer %0d still held by %s", i, ptr, cell_pkt[ptr].show()));
      else if (cell_free_at.exists(ptr) && cell_free_at[ptr] + 1 > cycle)
        fail($sformatf("lane %0d grants pointer %0d before the cycle after it is counted free", i, ptr));
      if (cell_free_at.exists(ptr)) begin
        if (cell_free_at[ptr] + 1 == cycle) fast_reuse++;
        if (cell_free_at[ptr] + 1 == cycle && cell_was_mcast[ptr]) cov.hit("mcast_release_regrant");
        if (reuse_gap == 0 || cycle - cell_free_at[ptr] + 1 < reuse_gap) reuse_gap = cycle - cell_free_at[ptr] + 1;
      end
      note_grant(packet, ptr);
      lane_grants[i]++;
      packet.cells.push_back(ptr);
      cell_pkt[ptr]  = packet;
      cell_deps[ptr] = 0;
      change = none();
      change.free_cells = -1;
      post(cycle + 1, change);
      if (idx == packet.len - 1) begin
        packet.complete   = 1;
        packet.done_cycle = cycle;
        note_completion(i, packet);
        void'(to_grant[i].pop_front());
      end
    end
  endfunction

  // ===========================================================================
  // Decisions presented on the pins
  // ===========================================================================
  function void decisions_out(ick_sample s);
    for (int i = 0; i < 2; i++) begin
      ick_pkt packet;
      bit due = awaited[i].size() > 0 && awaited[i][0].accept_cycle + LATENCY == cycle;
      if (!s.dec_valid[i]) begin
        if (due) begin
          fail($sformatf("lane %0d no decision for %s", i, awaited[i][0].show()));
          void'(awaited[i].pop_front());
        end
        continue;
      end
      if (!due) begin
        fail($sformatf("lane %0d decision tag %0h with no packet accepted five cycles before", i, s.dec_tag[i]));
        continue;
      end
      packet = awaited[i].pop_front();
      if (s.dec_tag[i] != packet.tag)
        fail($sformatf("lane %0d decision tag %0h, expected %s", i, s.dec_tag[i], packet.show()));
      if (s.dec_admit[i] != packet.admit)
        fail($sformatf("lane %0d %s admitted %04h, expected %04h (causes %s)", i, packet.show(),
                       s.dec_admit[i], packet.admit, causes(packet)));
      for (int p = 0; p < NP; p++)
        if (s.dec_cause[i][CAUSE_W*p +: CAUSE_W] != packet.cause[p])
          fail($sformatf("lane %0d %s port %0d cause %0d, expected %0d", i, packet.show(), p,
                         s.dec_cause[i][CAUSE_W*p +: CAUSE_W], packet.cause[p]));
    end
  endfunction

  function string causes(ick_pkt packet);
    string str = "";
    for (int p = 0; p < NP; p++) if (packet.dest[p]) str = {str, $sformatf("%0d:%0d ", p, packet.cause[p])};
    return str;
  endfunction

  // ===========================================================================
  // Record slots, section 4.2
  // ===========================================================================
  // Counts the slots in use in the next cycle. A dropped packet accepted in t
  // frees its slot from t + 5, and an admitted one from the cycle after its
  // first grant is presented.
  function void record_slots(ick_sample s);
    for (int i = 0; i < 2; i++) begin
      while (slot_drops[i].size() > 0 && slot_drops[i][0] + 4 <= cycle) begin
        void'(slot_drops[i].pop_front());
        lane_slots[i]--;
      end
      if (s.grant_valid[i] && s.grant_first[i] && !grant_held[i]) lane_slots[i]--;
      grant_held[i] = s.grant_valid[i] && !s.grant_ready[i];
      if (lane_slots[i] < 0) fail($sformatf("lane %0d presents more first grants than it holds records", i));
    end
  endfunction

  // ===========================================================================
  // Admission, sections 5.2 to 5.6
  // ===========================================================================
  function void accepts(ick_sample s);
    ick_pkt both [2];
    int     unreserved = sizes.num_cells - counts.buf_used;
    for (int i = 0; i < 2; i++) begin
      ick_pkt packet;
      bit lane_short;
      if (!(s.enq_valid[i] && s.enq_ready[i])) continue;
      packet = new(s.enq_length[i], s.enq_dest[i], s.enq_class[i], s.enq_src[i], s.enq_prio[i]);
      packet.tag          = s.enq_tag[i];
      packet.lane         = i;
      packet.id           = decisions;
      packet.accept_cycle = cycle;
      lane_slots[i]++;
      lane_short = lane_slots[i] >= LOSSY_SLOTS && active.lossless != 0;
      decide(packet, lane_short);
      if (packet.admit == 0) slot_drops[i].push_back(cycle);
      if (record) history.push_back(packet);
      awaited[i].push_back(packet);
      if (packet.admit != 0) to_grant[i].push_back(packet);
      both[i] = packet;
    end
    if (both[0] != null && both[1] != null && both[0].cls == both[1].cls && !both[0].invalid &&
        !both[1].invalid) begin
      if ((both[0].admit & both[1].admit) != 0) cov.hit("lanes_same_queue");
      if (both[0].admit != 0 && both[0].admit != both[0].dest && (both[0].dest & both[1].dest) != 0)
        cov.hit("lane0_partial_shared_queue");
      if (both[0].admit != 0 && (both[0].dest & ~both[0].admit & both[1].dest) != 0) lane0_partial_cross++;
    end
    if (both[0] != null && both[1] != null && unreserved == 1) note_one_cell(both[0], both[1]);
  endfunction

  function void decide(ick_pkt packet, bit lane_short = 0);
    int n = packet.len;
    int k = popcount16(packet.dest);
    int r = packet.prio;
    int g = group_of(packet.src, r);
    int drop_all = C_ADMIT;
    int m = active.shared_size;
    bit room = counts.sh + n <= m;

    decisions++;
    packet.group    = g;
    packet.lossless = active.lossless[r];
    packet.admit    = 0;
    foreach (packet.cause[p]) packet.cause[p] = C_ADMIT;

    if (n == 0 || n > MAX_LEN || packet.dest == 0) begin
      packet.invalid = 1;
      cov.hit("drop_invalid");
      invalid_count++;
      invalid_seen = 1;
      for (int p = 0; p < NP; p++)
        if (packet.dest[p]) begin
          packet.cause[p] = C_INVALID;
          drop_count[queue_of(p, packet.cls)][C_INVALID]++;
        end
      return;
    end

    if (counts.buf_used + n > sizes.num_cells)
      drop_all = C_BUFFER;
    else if (!packet.lossless && lane_short) begin
      drop_all = C_LANE;
      lossy_yields++;
      cov.hit("lossy_lane_yield");
    end
    else if (!packet.lossless && sizes.usable_descs - counts.desc - active.desc_reserve < k)
      drop_all = C_DESC;
    else if (packet.lossless && sizes.usable_descs - counts.desc < k)
      drop_all = C_DESC;
    else if (!packet.lossless && counts.gs[g] + n > active.group_limit[r])
      drop_all = C_INGRESS;
    else if (packet.lossless) begin
      if (counts.gs[g] + n <= active.group_limit[r] && room)
        packet.headroom = 0;
      else if (counts.gh[g] + n <= active.headroom_limit[r] && counts.hr + n <= active.headroom_size)
        packet.headroom = 1;
      else
        drop_all = C_HEADROOM;
    end

    for (int p = 0; p < NP; p++) begin
      if (!packet.dest[p]) continue;
      if (drop_all != C_ADMIT)
        packet.cause[p] = drop_all;
      else if (!packet.lossless)
        packet.cause[p] = policy_cause(queue_of(p, packet.cls), n, room);
      if (packet.cause[p] == C_ADMIT)
        packet.admit[p] = 1;
      else
        drop_count[queue_of(p, packet.cls)][packet.cause[p]]++;
      if (packet.cause[p] inside {C_QUEUE, C_SHARED} && lowered_queue[queue_of(p, packet.cls)] &&
          above_limit(active, queue_of(p, packet.cls)))
        lowered_drops++;
    end

    if (packet.lossless && drop_all == C_ADMIT && sizes.usable_descs - counts.desc - active.desc_reserve < k)
      desc_reserve_saves++;
    cover_causes(packet);
    if (packet.lossless && packet.admit != packet.dest) lossless_drops++;
    if (packet.admit == 0) return;
    admit(packet);
  endfunction

  function void cover_causes(ick_pkt packet);
    bit [C_LANE:0] seen = 0;
    string name [C_LANE + 1] = '{"", "drop_invalid", "drop_buffer", "drop_desc", "drop_ingress", "drop_headroom",
                                 "drop_queue", "drop_shared", "drop_lane"};
    foreach (packet.cause[p]) seen[packet.cause[p]] = 1;
    for (int c = C_BUFFER; c <= C_LANE; c++) if (seen[c]) cov.hit(name[c]);
  endfunction

  function int policy_cause(int q, int n, bit room);
    int qn = counts.q[q] + n;
    int a  = active.alpha[q];
    string name [8] = '{"policy_sharing", "policy_partition", "policy_max_length", "policy_min_alloc",
                        "policy_dynamic", "policy_reserved", "policy_reserved", "policy_reserved"};
    cov.hit(name[active.policy[q]]);
    if (active.policy[q] == P_DYNAMIC) cov.hit($sformatf("alpha_%0d", a));
    case (active.policy[q])
      P_PARTITION:
        return (qn <= active.max_q[q]) ? C_ADMIT : C_QUEUE;
      P_MAXLEN:
        return (qn > active.max_q[q]) ? C_QUEUE : room ? C_ADMIT : C_SHARED;
      P_MINALLOC: begin
        if (qn <= active.min_q[q]) begin
          if (!room) min_admit_no_room++;
          return C_ADMIT;
        end
        return (qn > active.max_q[q]) ? C_QUEUE : room ? C_ADMIT : C_SHARED;
      end
      P_DYNAMIC: begin
        longint lhs  = 4 * longint'(qn);
        longint rhs  = (longint'(active.shared_size) - counts.sh) * (longint'(1) << a);
        if (qn <= active.min_q[q]) begin
          if (!room) min_admit_no_room++;
          return C_ADMIT;
        end
        return (lhs > rhs) ? C_QUEUE : room ? C_ADMIT : C_SHARED;
      end
      default:
        return room ? C_ADMIT : C_SHARED;
    endcase
  endfunction

  function void admit(ick_pkt packet);
    int n = packet.len;
    ick_delta_t change = none();

    packet.copies      = popcount16(packet.admit);
    packet.copies_left = packet.copies;
    counts.buf_used += n;
    counts.desc     += packet.copies;
    lane_descs[packet.lane] += packet.copies;
    if (lane_descs[packet.lane] > sizes.usable_descs / 2) lane_over_pool++;
    change.buffer = n;
    change.descs  = packet.copies;
    change.group  = packet.group;
    if (packet.headroom) begin
      counts.hr += n;
      headroom_charges++;
      counts.gh[packet.group] += n;
      change.headroom       = n;
      change.group_headroom = n;
    end else begin
      counts.sh += n;
      counts.gs[packet.group] += n;
      change.shared       = n;
      change.group_shared = n;
    end
    post(cycle + 4, change);

    for (int p = 0; p < NP; p++)
      if (packet.admit[p]) begin
        int q = queue_of(p, packet.cls);
        ick_delta_t queue_change = none();
        counts.q[q] += n;
        queue_change.queue       = q;
        queue_change.queue_cells = n;
        post(cycle + 4, queue_change);
        if (queue[q].size() == 0) queue_head_since[q] = cycle;
        queue[q].push_back(packet);
        admit_pkts[q]++;
      end
  endfunction

  // ===========================================================================
  // Cover points sampled at a reset or a commit
  // ===========================================================================
  function void cover_reset();
    bit all_busy = 1;
    for (int q = 0; q < num_queues; q++) if (counts.q[q] == 0) all_busy = 0;
    if (all_busy) cov.hit("reset_all_queues_busy");
    if (!idle() && presetn_last) cov.hit("core_reset_mid_traffic");
    note_reset();
  endfunction

  // A commit that leaves a queue or the shared pool above its lowered limit
  function void cover_lowered(ick_cfg next);
    bit above = counts.sh > next.shared_size && next.shared_size < active.shared_size;
    for (int q = 0; q < num_queues; q++)
      if (next.policy[q] inside {P_PARTITION, P_MAXLEN, P_MINALLOC} && counts.q[q] > next.max_q[q] &&
          next.max_q[q] < active.max_q[q])
        above = 1;
    if (above) cov.hit("lowered_threshold_above");
    note_lowered(next);
  endfunction

  // APB side, sampled on pclk
  function void cover_apb(bit presetn, bit psel, bit core_rst_n);
    if (presetn_last && !presetn && core_rst_n && !idle()) cov.hit("apb_reset_mid_traffic");
    if (!presetn_last && presetn && psel) cov.hit("apb_first_cycle_access");
    presetn_last = presetn;
  endfunction

  // ===========================================================================
  // Corner and review events
  // ===========================================================================
  // Queues holding cells, and multicast cells with some copies gone, as the
  // reset takes them
  function void note_reset();
    queues_held_at_reset = 0;
    foreach (counts.q[q]) if (counts.q[q] > 0 && visible.q[q] > 0) queues_held_at_reset++;
    if (queues_held_at_reset == num_queues) resets_all_queues_held++;
    foreach (cell_deps[ptr])
      if (cell_deps[ptr] > 0 && cell_pkt.exists(ptr) && cell_pkt[ptr].copies > 1 && !stale_refcount.exists(ptr)) begin
        stale_refcount[ptr] = 1;
        stale_at_reset++;
      end
  endfunction

  // A queue is above its limit when a lossy packet of one cell would be dropped
  // by its policy for the queue count or for the shared pool it already holds.
  function bit above_limit(ick_cfg cfg, int q);
    int     occupancy = counts.q[q];
    longint room      = longint'(cfg.shared_size) - counts.sh;
    if (occupancy == 0) return 0;
    case (cfg.policy[q])
      P_PARTITION: return occupancy > cfg.max_q[q];
      P_MAXLEN:    return occupancy > cfg.max_q[q] || room < 0;
      P_MINALLOC:  return occupancy > cfg.max_q[q] || (occupancy > cfg.min_q[q] && room < 0);
      P_DYNAMIC:   return occupancy > cfg.min_q[q] && (4 * longint'(occupancy) > room * (longint'(1) << cfg.alpha[q]) || room < 0);
      default:     return room < 0;
    endcase
  endfunction

  function void note_lowered(ick_cfg next);
    for (int q = 0; q < num_queues; q++) begin
      bit now_above = above_limit(next, q);
      if (now_above && !above_limit(active, q)) begin
        lowered_above++;
        lowered_queue[q] = 1;
      end else if (!now_above)
        lowered_queue[q] = 0;
    end
  endfunction

  // A copy of the packet has sent cell idx and still has its successor to send
  function bit successor_pending(ick_pkt packet, int idx);
    foreach (port_busy[p])
      if (port_busy[p] && port_pkt[p] == packet && port_idx[p] == idx + 1) return 1;
    return 0;
  endfunction

  function void note_release(ick_pkt packet, int idx, int ptr);
    bank_return_at.push_back(cycle + 3);
    bank_return_bank.push_back(ptr % 4);
    if (stale_regranted.exists(ptr)) begin
      stale_releases++;
      stale_regranted.delete(ptr);
    end
    if (packet.copies > 1 && idx < packet.len - 1) begin
      freed_pkt[ptr] = packet;
      freed_idx[ptr] = idx;
    end
  endfunction

  // Both lanes with a cell due and one free pointer, and a lane stalled on a
  // cell with a successor while every other free pointer lies in its bank
  function void note_grant_wait(ick_sample s);
    int avail [4];
    while (bank_return_at.size() > 0 && bank_return_at[0] <= cycle) begin
      bank_free[bank_return_bank.pop_front()]++;
      void'(bank_return_at.pop_front());
    end
    if (visible.free_cells == 1 && due_grants(0) && due_grants(1)) last_pointer_waits++;

    avail = bank_free;
    for (int i = 0; i < 2; i++) if (s.grant_valid[i]) avail[s.grant_cell[i] % 4]--;
    for (int i = 0; i < 2; i++) begin
      int bank = s.grant_cell[i] % 4;
      bit held = s.grant_valid[i] && !s.grant_ready[i] && to_grant[i].size() > 0 &&
                 to_grant[i][0].cells.size() < to_grant[i][0].len - 1;
      bit other_wants = due_grants(1 - i) && !(s.grant_valid[1 - i] && !s.grant_ready[1 - i]);
      if (held && other_wants && avail[bank] > 0 &&
          avail[0] + avail[1] + avail[2] + avail[3] == avail[bank])
        bank_turn_waits++;
    end
  endfunction

  function void note_grant(ick_pkt packet, int ptr);
    if (cell_free_at.exists(ptr) && cell_free_at[ptr] + 1 == cycle && cell_was_mcast[ptr]) mcast_regrant_first++;
    if (stale_refcount.exists(ptr)) begin
      if (packet.copies > 1) begin
        stale_regrants++;
        stale_regranted[ptr] = 1;
      end
      stale_refcount.delete(ptr);
    end
    if (freed_pkt.exists(ptr)) begin
      if (successor_pending(freed_pkt[ptr], freed_idx[ptr])) mcast_regrant_early++;
      freed_pkt.delete(ptr);
      freed_idx.delete(ptr);
    end
    bank_free[ptr % 4]--;
  endfunction

  // An older packet of a shared queue still granting on the other lane is
  // overtaken by this one
  function void note_completion(int lane, ick_pkt packet);
    for (int k = 0; k < to_grant[1 - lane].size(); k++) begin
      ick_pkt older = to_grant[1 - lane][k];
      if (older.id < packet.id && older.cls == packet.cls && (older.admit & packet.admit) != 0)
        overtaken_by[older.id]++;
    end
    if (overtaken_by.exists(packet.id)) begin
      if (overtaken_by[packet.id] >= 2) order_overtaken++;
      overtaken_by.delete(packet.id);
    end
  endfunction

  // Both lanes accepted in one cycle with one unreserved cell before them:
  // lane 0 admitted, lane 1 dropped for the buffer at every port
  function void note_one_cell(ick_pkt first, ick_pkt second);
    bit buffer_everywhere = second.admit == 0 && !second.invalid;
    if (first.invalid || first.admit == 0) return;
    for (int p = 0; p < NP; p++)
      if (second.dest[p] && second.cause[p] != C_BUFFER) buffer_everywhere = 0;
    if (buffer_everywhere) one_cell_two_lanes++;
  endfunction

  // ===========================================================================
  // Drain state
  // ===========================================================================
  function int copies_waiting();
    int n = 0;
    foreach (queue[q]) n += queue[q].size();
    foreach (port_busy[p]) n += port_busy[p];
    return n;
  endfunction

  // A handshake of the last sample and a counter change still queued count
  // as work, because the model takes both in one cycle later.
  function bit idle();
    if (last != null && (last.enq_valid & last.enq_ready) != 0) return 0;
    foreach (pending[i]) if (pending[i].size() > 0) return 0;
    return copies_waiting() == 0 && awaited[0].size() == 0 && awaited[1].size() == 0 &&
           to_grant[0].size() == 0 && to_grant[1].size() == 0;
  endfunction

  function void check_drained();
    if (!idle()) fail($sformatf("drain left %0d packet copies", copies_waiting()));
    if (cell_pkt.size() != 0) fail($sformatf("drain left %0d cells referenced", cell_pkt.size()));
    if (visible.free_cells != sizes.num_cells) fail($sformatf("drain left %0d free cells", visible.free_cells));
    if (visible.buf_used != 0 || visible.sh != 0 || visible.hr != 0 || visible.desc != 0)
      fail("drain left a pool counter above zero");
    foreach (visible.q[q]) if (visible.q[q] != 0) fail($sformatf("drain left Q[%0d] = %0d", q, visible.q[q]));
    foreach (visible.gs[g]) if (visible.gs[g] != 0 || visible.gh[g] != 0) fail($sformatf("drain left group %0d charged", g));
  endfunction

  // ===========================================================================
  // Registers, section 9
  // ===========================================================================
  function int count_mask();
    return (1 << sizes.count_w) - 1;
  endfunction

  function int desc_mask();
    return (1 << sizes.dcount_w) - 1;
  endfunction

  // A block of count registers, one per priority, port, queue or group
  function bit in_block(int addr, int base, int count, int stride);
    return addr >= base && addr < base + count * stride;
  endfunction

  // Returns 0 for an unmapped offset. Dynamic registers depend on traffic.
  function bit predict(int addr, output bit [31:0] data, output bit dynamic);
    ick_cfg sh = shadow;
    data    = 0;
    dynamic = 0;
    if (addr[1:0] != 0) return 0;
    case (addr)
      R_ID:              data = ID_VALUE;
      R_STATUS:          data = 1;
      R_CONTROL:         data = 0;
      R_ERROR:           begin data = {invalid_seen, commit_refused}; dynamic = 1; end
      R_CREDIT_OVERFLOW: begin data = credit_flag; dynamic = 1; end
      R_FREE_CELLS:      begin data = visible.free_cells; dynamic = 1; end
      R_BUFFER_USED:     begin data = visible.buf_used; dynamic = 1; end
      R_SHARED_USED:     begin data = visible.sh; dynamic = 1; end
      R_HEADROOM_USED:   begin data = visible.hr; dynamic = 1; end
      R_DESC_USED:       begin data = visible.desc; dynamic = 1; end
      R_INVALID_COUNT:   begin data = invalid_count; dynamic = 1; end
      R_BUFFER_WM:       begin data = mark_buf; dynamic = 1; end
      R_SHARED_WM:       begin data = mark_sh; dynamic = 1; end
      R_HEADROOM_WM:     begin data = mark_hr; dynamic = 1; end
      R_DESC_WM:         begin data = mark_desc; dynamic = 1; end
      R_SHARED_SIZE:     data = sh.shared_size;
      R_HEADROOM_SIZE:   data = sh.headroom_size;
      R_DESC_RESERVE:    data = sh.desc_reserve;
      R_LOSSLESS:        data = sh.lossless;
      R_SHARED_XOFF_M:   data = sh.shared_xoff_margin;
      R_SHARED_XON_M:    data = sh.shared_xon_margin;
      R_DESC_XOFF_M:     data = sh.desc_xoff_margin;
      R_DESC_XON_M:      data = sh.desc_xon_margin;
      default: begin
        if (in_block(addr, R_GROUP_LIMIT, num_classes, 'h10)) begin
          int r = (addr - 'h0200) / 16;
          case (addr % 16)
            0:  data = sh.group_limit[r];
            4:  data = sh.headroom_limit[r];
            8:  data = sh.xoff[r];
            12: data = sh.xon[r];
          endcase
        end else if (in_block(addr, R_CREDIT_LIMIT, num_ports, 'h4)) begin
          data = credit_limit[(addr - 'h0300) / 4];
        end else if (in_block(addr, R_POLICY, num_queues, 'h10)) begin
          int q = (addr - 'h1000) / 16;
          case (addr % 16)
            0:  data = sh.policy[q] | (sh.alpha[q] << 4);
            4:  data = sh.min_q[q];
            8:  data = sh.max_q[q];
            12: data = level[q] | (quantum[q] << 8);
          endcase
        end else if (in_block(addr, R_QUEUE_COUNT, num_queues, 'h4)) begin
          data = visible.q[(addr - 'h2000) / 4];
          dynamic = 1;
        end else if (in_block(addr, R_QUEUE_WM, num_queues, 'h4)) begin
          data = mark_queue[(addr - 'h2400) / 4];
          dynamic = 1;
        end else if (in_block(addr, R_GROUP_WM, num_groups, 'h4)) begin
          data = mark_group[(addr - 'h2800) / 4];
          dynamic = 1;
        end else if (in_block(addr, R_PAUSE_STATE, pause_words(), 'h4)) begin
          data = pause_expected[32 * ((addr - R_PAUSE_STATE) / 4) +: 32];
          dynamic = 1;
        end else if (drop_counter(addr)) begin
          data = drop_count[(addr - R_DROP_COUNT) / DROP_STRIDE][(addr % DROP_STRIDE) / 4];
          dynamic = 1;
        end else
          return 0;
      end
    endcase
    return 1;
  endfunction

  function int pause_words();
    return (num_groups + 31) / 32;
  endfunction

  // Causes 1 to C_LANE of each queue's block are mapped
  function bit drop_counter(int addr);
    int c = (addr % DROP_STRIDE) / 4;
    return addr >= R_DROP_COUNT && addr < R_DROP_COUNT + DROP_STRIDE * num_queues && addr % 4 == 0 &&
           c >= C_INVALID && c <= C_LANE;
  endfunction

  function int merge(int old, bit [31:0] wdata, bit [3:0] strb, int mask);
    bit [31:0] bytes;
    for (int b = 0; b < 4; b++) bytes[8*b +: 8] = {8{strb[b]}};
    return ((old & ~bytes) | (wdata & bytes)) & mask;
  endfunction

  // Applies a completed write. Returns 1 when it starts a commit.
  function bit write(int addr, bit [31:0] wdata, bit [3:0] strb);
    ick_cfg sh = shadow;
    bit [31:0] bytes;
    bit [31:0] tmp;
    for (int b = 0; b < 4; b++) bytes[8*b +: 8] = {8{strb[b]}};
    if (strb == 0) return 0;
    case (addr)
      R_CONTROL:         return wdata[0] & strb[0];
      R_ERROR: begin
        if (wdata[0] & strb[0]) commit_refused = 0;
        if (wdata[1] & strb[0]) invalid_seen   = 0;
      end
      R_CREDIT_OVERFLOW: credit_flag &= ~(wdata[15:0] & bytes[15:0]);
      R_INVALID_COUNT:   invalid_count = 0;
      R_BUFFER_WM:       mark_buf  = visible.buf_used;
      R_SHARED_WM:       mark_sh   = visible.sh;
      R_HEADROOM_WM:     mark_hr   = visible.hr;
      R_DESC_WM:         mark_desc = visible.desc;
      R_SHARED_SIZE:     sh.shared_size        = merge(sh.shared_size, wdata, strb, count_mask());
      R_HEADROOM_SIZE:   sh.headroom_size      = merge(sh.headroom_size, wdata, strb, count_mask());
      R_DESC_RESERVE:    sh.desc_reserve       = merge(sh.desc_reserve, wdata, strb, desc_mask());
      R_LOSSLESS:        sh.lossless           = merge(sh.lossless, wdata, strb, all_classes());
      R_SHARED_XOFF_M:   sh.shared_xoff_margin = merge(sh.shared_xoff_margin, wdata, strb, count_mask());
      R_SHARED_XON_M:    sh.shared_xon_margin  = merge(sh.shared_xon_margin, wdata, strb, count_mask());
      R_DESC_XOFF_M:     sh.desc_xoff_margin   = merge(sh.desc_xoff_margin, wdata, strb, desc_mask());
      R_DESC_XON_M:      sh.desc_xon_margin    = merge(sh.desc_xon_margin, wdata, strb, desc_mask());
      default: begin
        if (in_block(addr, R_GROUP_LIMIT, num_classes, 'h10)) begin
          int r = (addr - 'h0200) / 16;
          case (addr % 16)
            0:  sh.group_limit[r]    = merge(sh.group_limit[r], wdata, strb, count_mask());
            4:  sh.headroom_limit[r] = merge(sh.headroom_limit[r], wdata, strb, count_mask());
            8:  sh.xoff[r]           = merge(sh.xoff[r], wdata, strb, count_mask());
            12: sh.xon[r]            = merge(sh.xon[r], wdata, strb, count_mask());
          endcase
        end else if (in_block(addr, R_CREDIT_LIMIT, num_ports, 'h4)) begin
          int p = (addr - 'h0300) / 4;
          credit_limit[p] = merge(credit_limit[p], wdata, strb, 'hFF);
        end else if (in_block(addr, R_POLICY, num_queues, 'h10)) begin
          int q = (addr - 'h1000) / 16;
          case (addr % 16)
            0: begin
              tmp = merge(sh.policy[q] | (sh.alpha[q] << 4), wdata, strb, 'h77);
              sh.policy[q] = tmp[2:0];
              sh.alpha[q]  = tmp[6:4];
            end
            4:  sh.min_q[q] = merge(sh.min_q[q], wdata, strb, count_mask());
            8:  sh.max_q[q] = merge(sh.max_q[q], wdata, strb, count_mask());
            12: begin
              tmp = merge(level[q] | (quantum[q] << 8), wdata, strb, 'hFF07);
              level[q]   = tmp[2:0];
              quantum[q] = tmp[15:8];
            end
          endcase
        end else if (in_block(addr, R_QUEUE_WM, num_queues, 'h4)) begin
          int q = (addr - 'h2400) / 4;
          mark_queue[q] = visible.q[q];
        end else if (in_block(addr, R_GROUP_WM, num_groups, 'h4)) begin
          int g = (addr - 'h2800) / 4;
          mark_group[g] = visible.gs[g] + visible.gh[g];
        end else if (drop_counter(addr)) begin
          drop_count[(addr - R_DROP_COUNT) / DROP_STRIDE][(addr % DROP_STRIDE) / 4] = 0;
        end
      end
    endcase
    return 0;
  endfunction

  // Section 9.2 check, done when the commit write completes
  function bit commit_fits();
    return shadow.fit_sum() <= sizes.num_cells;
  endfunction

endclass

// =============================================================================
// ick_fab_fabric.svh : fabric planes with delay, loss and faults
// =============================================================================

// -----------------------------------------------------------------------------
// A word on its way to a receiver
// -----------------------------------------------------------------------------
typedef struct {
  longint due;
  word_t  word;
  bit     error;
  longint sent_at;
  longint stalls_at;
} flight_t;

// -----------------------------------------------------------------------------
// Directed faults
// -----------------------------------------------------------------------------
// A rule matches words by type, source, destination and fields, and then
// drops them or gives them a fixed delay. count is the number of words it
// still takes (negative for no limit).
typedef enum int {F_DROP, F_DELAY, F_ERROR} fault_action_t;

class fab_fault;
  int            kind;
  int            src;
  int            dst;
  int            seq;
  int            ack;
  int            init;
  fault_action_t action;
  int            delay;
  int            count;
  longint        from;
  longint        stop_at;
  int            hits;
  bit [31:0]     last_data;
  int            last_link;

  function new(int kind, int src, int dst, fault_action_t action, int delay = 0, int count = 1);
    this.kind   = kind;
    this.src    = src;
    this.dst    = dst;
    this.seq    = -1;
    this.ack    = -1;
    this.init   = -1;
    this.action = action;
    this.delay  = delay;
    this.count  = count;
    this.from   = 0;
    this.stop_at  = -1;
    this.hits   = 0;
  endfunction

  function bit applies(msg_t m);
    if (count == 0) return 0;
    if (now < from || (stop_at >= 0 && now > stop_at)) return 0;
    if (kind >= 0 && m.kind != kind) return 0;
    if (src >= 0 && m.src != src) return 0;
    if (dst >= 0 && m.dst != dst) return 0;
    if (seq >= 0 && (m.kind != T_DATA || m.seq != seq)) return 0;
    if (ack >= 0 && (m.kind != T_CREDIT || m.ack != ack)) return 0;
    if (init >= 0 && (m.kind != T_STATUS || m.init != init)) return 0;
    return 1;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Fabric
// -----------------------------------------------------------------------------
// Link k of every node goes to plane k, which delivers to link k of the
// destination node after a delay drawn per word. Words on one link can
// overtake each other. A receiver takes at most one word per link per cycle,
// so a word waits behind others that are due first.
class fab_fabric;
  int            delay_min;
  int            delay_max;
  real           p_loss;
  real           p_loss_ctrl;
  real           p_error;
  real           p_repeat_ctrl;
  real           p_ready;
  int            node_end  [NN];
  bit            link_ok   [MAX_ENDS][MAX_LINKS];
  flight_t       queue     [MAX_ENDS][MAX_LINKS][$];
  longint        stalls    [MAX_ENDS][MAX_LINKS];
  fab_fault      faults    [$];
  fab_scoreboard sb;

  longint        words_sent   [MAX_ENDS][MAX_LINKS];
  longint        words_lost;
  longint        data_lost;
  longint        data_errors;
  longint        ctrl_lost;
  longint        ctrl_repeated;
  longint        words_unroutable;
  longint        link_down_lost;
  longint        words_late;
  int            queue_grace;
  int            max_delay_seen;

  function new(fab_scoreboard sb);
    this.sb       = sb;
    delay_min     = 20;
    delay_max     = 80;
    p_loss        = 0.0;
    p_loss_ctrl   = 0.0;
    p_error       = 0.0;
    p_repeat_ctrl = 0.0;
    p_ready       = 1.0;
    foreach (node_end[n]) node_end[n] = -1;
    foreach (link_ok[e, l]) link_ok[e][l] = 1;
    foreach (words_sent[e, l]) begin
      words_sent[e][l] = 0;
      stalls[e][l]     = 0;
    end
    words_lost       = 0;
    data_lost        = 0;
    data_errors      = 0;
    ctrl_lost        = 0;
    ctrl_repeated    = 0;
    words_unroutable = 0;
    link_down_lost   = 0;
    words_late       = 0;
    queue_grace      = 40;
    max_delay_seen   = 0;
  endfunction

  function void attach(int node, int end_id);
    node_end[node] = end_id;
  endfunction

  function void detach_node(int node);
    node_end[node] = -1;
  endfunction

  function void add_fault(fab_fault f);
    faults.push_back(f);
  endfunction

  // ---------------------------------------------------------------------------
  // Words into the fabric
  // ---------------------------------------------------------------------------
  function void lose(msg_t m, string why);
    words_lost++;
    if (m.kind == T_DATA) begin
      data_lost++;
      sb.fabric_lost(m.data);
    end else begin
      ctrl_lost++;
    end
  endfunction

  function void place(int e, int l, word_t w, bit error, int delay);
    flight_t f;
    int i;
    f.due     = now + delay;
    f.word    = w;
    f.error   = error;
    f.sent_at = now;
    f.stalls_at = stalls[e][l];
    i = queue[e][l].size();
    while (i > 0 && queue[e][l][i-1].due > f.due) i--;
    queue[e][l].insert(i, f);
  endfunction

  function void send(int from_end, int l, word_t w);
    msg_t m = decode(w);
    int   e;
    int   delay;
    bit   error = 0;
    bit   drop = 0;
    bit   fixed = 0;

    words_sent[from_end][l]++;
    if (m.kind == T_DATA) sb.add(m);
    if (!link_ok[from_end][l]) begin
      link_down_lost++;
      lose(m, "link down at sender");
      return;
    end
    e = node_end[m.dst];
    if (e < 0) begin
      words_unroutable++;
      lose(m, "no such node");
      return;
    end
    if (!link_ok[e][l]) begin
      link_down_lost++;
      lose(m, "link down at receiver");
      return;
    end

    delay = range(delay_min, delay_max);
    foreach (faults[i])
      if (faults[i].applies(m)) begin
        faults[i].hits++;
        faults[i].last_data = m.data;
        faults[i].last_link = l;
        if (faults[i].count > 0) faults[i].count--;
        case (faults[i].action)
          F_DROP:  drop = 1;
          F_ERROR: error = 1;
          F_DELAY: begin
            delay = faults[i].delay;
            fixed = 1;
          end
        endcase
        break;
      end

    if (!fixed && !drop && !error) begin
      if (m.kind == T_DATA) begin
        drop  = chance(p_loss);
        error = !drop && chance(p_error);
      end else begin
        drop = chance(p_loss_ctrl);
      end
    end
    if (drop) begin
      lose(m, "lost");
      return;
    end
    if (error) begin
      if (m.kind == T_DATA) begin
        data_errors++;
        sb.fabric_lost(m.data);
      end
      // A corrupted word keeps its header here, so it reaches the same link
    end
    place(e, l, w, error, delay);
    if (m.kind != T_DATA && !fixed && chance(p_repeat_ctrl)) begin
      ctrl_repeated++;
      place(e, l, w, 0, range(delay_min, delay_max));
    end
  endfunction

  // A word made up by a test, for the header checks
  function void inject(int e, int l, word_t w, bit error, int delay);
    place(e, l, w, error, delay);
  endfunction

  // ---------------------------------------------------------------------------
  // Words out of the fabric
  // ---------------------------------------------------------------------------
  // A receiving link takes one word a cycle, so a burst to one node queues.
  // The fabric delivers or discards every word within its maximum delay, so
  // a word that has waited past it is discarded before it is offered. Cycles
  // in which the receiver held its link not ready do not count, because that
  // wait is the receiver's own. A directed fault can set a longer delay.
  function int max_delay();
    return delay_max + queue_grace;
  endfunction

  function void stalled(int e, int l);
    stalls[e][l]++;
  endfunction

  function bit expire(int e, int l);
    while (queue[e][l].size() > 0 && queue[e][l][0].due <= now &&
           (now - queue[e][l][0].due) - (stalls[e][l] - queue[e][l][0].stalls_at) > queue_grace) begin
      flight_t f = queue[e][l].pop_front();
      words_late++;
      if (!f.error) lose(decode(f.word), "late");
    end
    return 1;
  endfunction

  function bit head(int e, int l, output flight_t f);
    if (queue[e][l].size() == 0 || queue[e][l][0].due > now) return 0;
    f = queue[e][l][0];
    return 1;
  endfunction

  function void taken(int e, int l);
    flight_t f = queue[e][l].pop_front();
    msg_t m = decode(f.word);
    if (int'(now - f.sent_at) > max_delay_seen) max_delay_seen = int'(now - f.sent_at);
    if (m.kind == T_DATA && !f.error) sb.fabric_delivered(m.data);
  endfunction

  // ---------------------------------------------------------------------------
  // Link down and up
  // ---------------------------------------------------------------------------
  // Words in flight to a link that goes down are lost with it.
  function void set_link(int e, int l, bit up);
    if (link_ok[e][l] && !up) begin
      while (queue[e][l].size() > 0) begin
        flight_t f = queue[e][l].pop_front();
        link_down_lost++;
        if (!f.error) lose(decode(f.word), "link down at receiver");
      end
    end
    link_ok[e][l] = up;
  endfunction

  // A node in reset loses what is on its way to it
  function void clear_end(int e);
    for (int l = 0; l < num_links; l++)
      while (queue[e][l].size() > 0) begin
        flight_t f = queue[e][l].pop_front();
        if (!f.error) lose(decode(f.word), "receiver reset");
      end
  endfunction

  // No DATA word in flight; control messages go on all the time
  function bit idle();
    foreach (queue[e, l])
      for (int i = 0; i < queue[e][l].size(); i++)
        if (queue[e][l][i].word[1:0] == 2'(T_DATA)) return 0;
    return 1;
  endfunction
endclass

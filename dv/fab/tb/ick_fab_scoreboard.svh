// =============================================================================
// ick_fab_scoreboard.svh : end-to-end flow scoreboard
// =============================================================================

// -----------------------------------------------------------------------------
// One cell sent on a link and not yet accounted for
// -----------------------------------------------------------------------------
typedef struct {
  bit [31:0] data;
  int        seq;
  bit        eop;
  longint    sent_at;
  bit        flushable;
} sb_entry_t;

// -----------------------------------------------------------------------------
// Flow scoreboard
// -----------------------------------------------------------------------------
// Every DATA word that leaves a sender on a link is entered in its flow in
// sequence order. A delivered cell must be the flow's oldest entry, or every
// older entry must have been lost by the fabric, dropped by its sender when
// the sending node stopped being active, or dropped by a restart of the
// flow. Cells therefore arrive in order and once, and a cell is missing only
// when the fabric lost it or its sender dropped it.
class fab_scoreboard;
  sb_entry_t pending   [NN][NN][$];
  bit        lost_set  [bit [31:0]];
  bit        arrived   [bit [31:0]];
  bit        held_drop [bit [31:0]];
  longint    sent      [NN][NN];
  longint    delivered [NN][NN];
  longint    lost      [NN][NN];
  longint    lost_maybe [NN][NN];
  longint    flushed   [NN][NN];
  longint    held_dropped [NN][NN];
  longint    fabric_lost_count;
  longint    last_delivery;
  bit        quiet_mode;

  function new();
    foreach (sent[s, d]) begin
      sent[s][d]      = 0;
      delivered[s][d] = 0;
      lost[s][d]      = 0;
      lost_maybe[s][d] = 0;
      flushed[s][d]   = 0;
      held_dropped[s][d] = 0;
    end
    fabric_lost_count = 0;
    last_delivery     = 0;
  endfunction

  // A DATA word handed to the fabric
  function void add(msg_t m);
    sb_entry_t e;
    int i;
    e.data      = m.data;
    e.seq       = m.seq;
    e.eop       = m.eop;
    e.sent_at   = now;
    e.flushable = 0;
    if (token_src(m.data) != m.src || token_dst(m.data) != m.dst)
      fail("scoreboard", $sformatf("payload %08h does not belong to flow %0d->%0d", m.data, m.src, m.dst));
    i = pending[m.src][m.dst].size();
    while (i > 0 && newer(pending[m.src][m.dst][i-1].seq, m.seq)) i--;
    if (i > 0 && pending[m.src][m.dst][i-1].seq == m.seq && !pending[m.src][m.dst][i-1].flushable)
      fail("scoreboard", $sformatf("flow %0d->%0d sent seq %0d twice", m.src, m.dst, m.seq));
    pending[m.src][m.dst].insert(i, e);
    sent[m.src][m.dst]++;
  endfunction

  function void fabric_lost(bit [31:0] data);
    lost_set[data] = 1;
    fabric_lost_count++;
  endfunction

  // A cell that link transmit held when its node stopped being active. It
  // used up its number, so the receiver skips it or a restart passes over it.
  // A cell whose number is in doubt may not have been sent at all, so it is
  // taken as already dropped by a restart.
  function void held_dropped_cell(msg_t m, bit numbered);
    add(m);
    lost_set[m.data]  = 1;
    held_drop[m.data] = 1;
    held_dropped[m.src][m.dst]++;
    if (!numbered) excuse(m.data);
  endfunction

  function void fabric_delivered(bit [31:0] data);
    arrived[data] = 1;
  endfunction

  // A restart or reset may drop every cell the receiver holds or will get
  function void flush(int src, int dst);
    for (int i = 0; i < pending[src][dst].size(); i++) pending[src][dst][i].flushable = 1;
  endfunction

  // One cell whose fate a test leaves open
  function void excuse(bit [31:0] data);
    for (int i = 0; i < pending[token_src(data)][token_dst(data)].size(); i++)
      if (pending[token_src(data)][token_dst(data)][i].data == data)
        pending[token_src(data)][token_dst(data)][i].flushable = 1;
  endfunction

  function void flush_node(int node);
    for (int n = 0; n < NN; n++) begin
      flush(node, n);
      flush(n, node);
    end
  endfunction

  // A cell left the receiver of dst
  function int deliver(int src, int dst, bit [31:0] data, bit eop, string where);
    int k = -1;
    last_delivery = now;
    if (held_drop.exists(data))
      fail(where, $sformatf("cell %08h from %0d delivered, but its sender held it when its node stopped being active",
                            data, src));
    for (int i = 0; i < pending[src][dst].size(); i++)
      if (pending[src][dst][i].data == data) begin
        k = i;
        break;
      end
    if (k < 0) begin
      fail(where, $sformatf("cell %08h from %0d delivered but not outstanding (twice, or never sent)", data, src));
      return -1;
    end
    for (int i = 0; i < k; i++) begin
      sb_entry_t e = pending[src][dst].pop_front();
      if (lost_set.exists(e.data) && e.flushable) begin
        // skipped before the restart, or flushed by it
        lost_maybe[src][dst]++;
        lost_set.delete(e.data);
        held_drop.delete(e.data);
      end else if (lost_set.exists(e.data)) begin
        lost[src][dst]++;
        lost_set.delete(e.data);
        held_drop.delete(e.data);
      end else if (e.flushable) begin
        flushed[src][dst]++;
      end else begin
        fail(where, $sformatf("flow %0d->%0d: seq %0d (%08h, sent at %0d, %s) skipped before seq %0d",
                              src, dst, e.seq, e.data, e.sent_at,
                              arrived.exists(e.data) ? "delivered by the fabric" : "still in flight",
                              pending[src][dst][k-1-i].seq));
      end
      arrived.delete(e.data);
    end
    begin
      sb_entry_t e = pending[src][dst].pop_front();
      if (e.eop != eop)
        fail(where, $sformatf("flow %0d->%0d seq %0d: end of packet %0d, sent %0d", src, dst, e.seq, eop, e.eop));
      arrived.delete(e.data);
      lost_set.delete(e.data);
      held_drop.delete(e.data);
      delivered[src][dst]++;
      return e.seq;
    end
  endfunction

  // Highest count the receiver can have freed: the next number after the
  // last delivered cell, past every following cell that has arrived (it may
  // have left its window for a lane) or was lost or flushed. Flushed cells
  // of an old flow share numbers with the new one and are passed over.
  function int reachable_head(int src, int dst, int head);
    for (int i = 0; i < pending[src][dst].size(); i++) begin
      if (newer(head, pending[src][dst][i].seq)) continue;
      if (pending[src][dst][i].seq != head) break;
      if (!lost_set.exists(pending[src][dst][i].data) && !pending[src][dst][i].flushable &&
          !arrived.exists(pending[src][dst][i].data)) break;
      head = add16(head, 1);
    end
    return head;
  endfunction

  // Cells still outstanding that the fabric did not lose
  function int open_cells(int src, int dst);
    int n = 0;
    for (int i = 0; i < pending[src][dst].size(); i++)
      if (!lost_set.exists(pending[src][dst][i].data) && !pending[src][dst][i].flushable) n++;
    return n;
  endfunction

  function int tail_lost(int src, int dst, bit maybe = 0);
    int n = 0;
    for (int i = 0; i < pending[src][dst].size(); i++)
      if (lost_set.exists(pending[src][dst][i].data) && pending[src][dst][i].flushable == maybe) n++;
    return n;
  endfunction

  // At the end every cell that was not lost or flushed must have arrived
  function void check_drained(string where);
    foreach (pending[s, d]) begin
      int open = open_cells(s, d);
      if (open > 0) begin
        sb_entry_t e;
        for (int i = 0; i < pending[s][d].size(); i++)
          if (!lost_set.exists(pending[s][d][i].data) && !pending[s][d][i].flushable) begin
            e = pending[s][d][i];
            break;
          end
        fail(where, $sformatf("flow %0d->%0d: %0d cells never delivered, first seq %0d sent at %0d (%s), %0d outstanding from seq %0d",
                              s, d, open, e.seq, e.sent_at,
                              arrived.exists(e.data) ? "delivered by the fabric" : "still in flight",
                              pending[s][d].size(), pending[s][d][0].seq));
      end
    end
  endfunction

  function longint total_delivered();
    longint n = 0;
    foreach (delivered[s, d]) n += delivered[s][d];
    return n;
  endfunction

  function longint total_sent();
    longint n = 0;
    foreach (sent[s, d]) n += sent[s][d];
    return n;
  endfunction
endclass

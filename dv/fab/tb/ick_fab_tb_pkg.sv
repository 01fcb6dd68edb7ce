// =============================================================================
// ick_fab_tb_pkg.sv : ick_fab testbench classes and reference model
// =============================================================================
package ick_fab_tb_pkg;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // Node numbers and link words keep the product widths in the testbench,
  // and the top level converts the words of a smaller block. Arrays are sized
  // for the product, and only the first num_nodes and num_links are used.
  localparam int NN        = 32;
  localparam int MAX_LINKS = 4;
  localparam int LANES     = 2;
  localparam int NODE_W    = 5;
  localparam int HEADER_W  = 2 + 2 * NODE_W;
  localparam int BODY_W    = 49;
  localparam int LINK_W    = HEADER_W + BODY_W;
  localparam int MAX_ENDS  = 16;

  localparam int T_NONE    = 0;
  localparam int T_DATA    = 1;
  localparam int T_CREDIT  = 2;
  localparam int T_STATUS  = 3;

  localparam int S_DOWN    = 0;
  localparam int S_INIT    = 1;
  localparam int S_WAIT    = 2;
  localparam int S_UP      = 3;

  typedef bit [LINK_W-1:0] word_t;

  int     num_nodes = NN;
  int     num_links = MAX_LINKS;

  // ---------------------------------------------------------------------------
  // Run state shared by every object
  // ---------------------------------------------------------------------------
  longint now;
  int     errors;
  int     warnings;
  int     max_errors = 20;

  function automatic void fail(string where, string text);
    errors++;
    if (errors <= max_errors) $error("[%0d] %s: %s", now, where, text);
    if (errors == max_errors) $display("[%0d] further errors are counted only", now);
  endfunction

  function automatic void note(string where, string text);
    $display("[%0d] %s: %s", now, where, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Counts modulo 2^16
  // ---------------------------------------------------------------------------
  function automatic int diff16(int a, int b);
    return (a - b) & 16'hffff;
  endfunction

  function automatic bit newer(int a, int b);
    int d = diff16(a, b);
    return d >= 1 && d <= 32768;
  endfunction

  function automatic int add16(int a, int b);
    return (a + b) & 16'hffff;
  endfunction

  // ---------------------------------------------------------------------------
  // Link words
  // ---------------------------------------------------------------------------
  typedef struct {
    int        kind;
    int        src;
    int        dst;
    int        seq;
    bit        eop;
    bit [31:0] data;
    int        limit;
    int        base;
    bit        ack;
    bit        resync;
    int        number;
    int        sent;
    int        backlog;
    bit        init;
  } msg_t;

  function automatic msg_t msg_blank(int kind, int src, int dst);
    msg_t m;
    m.kind    = kind;
    m.src     = src;
    m.dst     = dst;
    m.seq     = 0;
    m.eop     = 0;
    m.data    = 0;
    m.limit   = 0;
    m.base    = 0;
    m.ack     = 0;
    m.resync  = 0;
    m.number  = 0;
    m.sent    = 0;
    m.backlog = 0;
    m.init    = 0;
    return m;
  endfunction

  function automatic word_t encode(msg_t m);
    word_t w = '0;
    bit [BODY_W-1:0] body = '0;
    w[1:0]                = 2'(m.kind);
    w[2 +: NODE_W]        = NODE_W'(m.src);
    w[2 + NODE_W +: NODE_W] = NODE_W'(m.dst);
    case (m.kind)
      T_DATA: begin
        body[0 +: 16] = 16'(m.seq);
        body[16]      = m.eop;
        body[17 +: 32] = m.data;
      end
      T_CREDIT: begin
        body[0 +: 16]  = 16'(m.limit);
        body[16 +: 16] = 16'(m.base);
        body[32]       = m.ack;
        body[33]       = m.resync;
      end
      T_STATUS: begin
        body[0 +: 16]  = 16'(m.number);
        body[16 +: 16] = 16'(m.sent);
        body[32 +: 16] = 16'(m.backlog);
        body[48]       = m.init;
      end
      default: ;
    endcase
    w[HEADER_W +: BODY_W] = body;
    return w;
  endfunction

  function automatic msg_t decode(word_t w);
    msg_t m;
    bit [BODY_W-1:0] body = w[HEADER_W +: BODY_W];
    m = msg_blank(int'(w[1:0]), int'(w[2 +: NODE_W]), int'(w[2 + NODE_W +: NODE_W]));
    case (m.kind)
      T_DATA: begin
        m.seq  = int'(body[0 +: 16]);
        m.eop  = body[16];
        m.data = body[17 +: 32];
      end
      T_CREDIT: begin
        m.limit  = int'(body[0 +: 16]);
        m.base   = int'(body[16 +: 16]);
        m.ack    = body[32];
        m.resync = body[33];
      end
      T_STATUS: begin
        m.number  = int'(body[0 +: 16]);
        m.sent    = int'(body[16 +: 16]);
        m.backlog = int'(body[32 +: 16]);
        m.init    = body[48];
      end
      default: ;
    endcase
    return m;
  endfunction

  // Unused body bits must be zero on every word a node sends
  function automatic bit spare_bits_clear(word_t w);
    bit [BODY_W-1:0] body = w[HEADER_W +: BODY_W];
    case (int'(w[1:0]))
      T_CREDIT: return body[BODY_W-1:34] == '0;
      default:  return 1'b1;
    endcase
  endfunction

  function automatic string msg_text(msg_t m);
    case (m.kind)
      T_DATA:   return $sformatf("DATA %0d->%0d seq %0d eop %0d data %08h", m.src, m.dst, m.seq, m.eop, m.data);
      T_CREDIT: return $sformatf("CREDIT %0d->%0d limit %0d base %0d ack %0d resync %0d",
                                 m.src, m.dst, m.limit, m.base, m.ack, m.resync);
      T_STATUS: return $sformatf("STATUS %0d->%0d number %0d sent %0d backlog %0d init %0d",
                                 m.src, m.dst, m.number, m.sent, m.backlog, m.init);
      default:  return $sformatf("NONE %0d->%0d", m.src, m.dst);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Payload tokens
  // ---------------------------------------------------------------------------
  // Every cell carries source, destination and its index in the flow, so a
  // delivered payload names exactly one sent cell.
  function automatic bit [31:0] token(int src, int dst, int index);
    return {5'(src), 5'(dst), 22'(index)};
  endfunction

  function automatic int token_src(bit [31:0] t);
    return int'(t[31:27]);
  endfunction

  function automatic int token_dst(bit [31:0] t);
    return int'(t[26:22]);
  endfunction

  // ---------------------------------------------------------------------------
  // Random draws
  // ---------------------------------------------------------------------------
  // $urandom on the seeded thread is used throughout, never randomize().
  function automatic real urand();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic bit chance(real p);
    if (p <= 0.0) return 0;
    if (p >= 1.0) return 1;
    return urand() < p;
  endfunction

  function automatic int range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(hi - lo));
  endfunction

  // ---------------------------------------------------------------------------
  // Node configuration
  // ---------------------------------------------------------------------------
  class fab_cfg;
    int        node_id;
    bit        enable;
    bit [31:0] peer_enable;
    bit [3:0]  link_enable;
    int        quantum;
    int        weight [NN];
    int        rate;
    int        depth;
    int        loss_timeout;
    int        quiet;
    int        refresh;
    int        status_step;
    int        window;

    function new(int node_id, int window);
      this.node_id = node_id;
      this.window  = window;
      enable       = 1;
      peer_enable  = '1;
      link_enable  = '1;
      quantum      = 8;
      foreach (weight[i]) weight[i] = 1;
      rate         = 512;
      depth        = 64;
      loss_timeout = 200;
      quiet        = 200;
      refresh      = 400;
      status_step  = 16;
    endfunction

    // rate is fixed point with 8 fraction bits, at most 2.0 cells per cycle
    function real rate_cells();
      return real'(rate) / 256.0;
    endfunction

    function fab_cfg copy();
      fab_cfg c = new(node_id, window);
      c.enable       = enable;
      c.peer_enable  = peer_enable;
      c.link_enable  = link_enable;
      c.quantum      = quantum;
      c.weight       = weight;
      c.rate         = rate;
      c.depth        = depth;
      c.loss_timeout = loss_timeout;
      c.quiet        = quiet;
      c.refresh      = refresh;
      c.status_step  = status_step;
      return c;
    endfunction
  endclass

  `include "ick_fab_scoreboard.svh"
  `include "ick_fab_fabric.svh"
  `include "ick_fab_node.svh"
  `include "ick_fab_agents.svh"
  `include "ick_fab_model.svh"
  `include "ick_fab_env.svh"
  `include "ick_fab_tests.svh"

endpackage

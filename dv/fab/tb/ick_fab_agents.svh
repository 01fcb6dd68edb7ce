// =============================================================================
// ick_fab_agents.svh : upstream, consumer, link and APB agents of a block
// =============================================================================

// -----------------------------------------------------------------------------
// Register offsets
// -----------------------------------------------------------------------------
// The offsets of sw/ick_fab_regs.h, which C syntax keeps out of SystemVerilog.
localparam int R_ID               = 'h0000;
localparam int R_STATUS           = 'h0004;
localparam int R_ERROR            = 'h0008;
localparam int R_LINK_UP          = 'h0010;
localparam int R_RX_FLOW_UP       = 'h0014;
localparam int R_TX_FLOW_STATE    = 'h0018;
localparam int R_NODE_CONTROL     = 'h0100;
localparam int R_NODE_ID          = 'h0104;
localparam int R_PEER_ENABLE      = 'h0108;
localparam int R_LINK_ENABLE      = 'h010C;
localparam int R_QUANTUM          = 'h0110;
localparam int R_RATE             = 'h0114;
localparam int R_BUCKET_DEPTH     = 'h0118;
localparam int R_LOSS_TIMEOUT     = 'h011C;
localparam int R_QUIET_TIME       = 'h0120;
localparam int R_REFRESH_PERIOD   = 'h0124;
localparam int R_STATUS_STEP      = 'h0128;
localparam int R_WEIGHT           = 'h0200;
localparam int R_RX_BASE          = 'h1000;
localparam int R_RX_STRIDE        = 'h20;
localparam int R_TX_BASE          = 'h2000;
localparam int R_TX_STRIDE        = 'h10;
localparam int R_LINK_BASE        = 'h3000;
localparam int R_LINK_STRIDE      = 'h20;
localparam bit [31:0] ID_VALUE    = 32'h49434602;

// Counter kinds, in register order within their group
typedef enum int {
  C_RX_DELIVERED, C_RX_LOST, C_RX_STALE, C_RX_DUPLICATE, C_RX_OUT_OF_WINDOW, C_RX_FLOW_DOWN,
  C_RX_RESTART, C_TX_SENT, C_TX_NO_CREDIT, C_TX_FLOW_DOWN, C_LINK_SENT, C_LINK_RECEIVED,
  C_LINK_CHECK_ERROR, C_LINK_HEADER_ERROR, C_LINK_DISCARDED
} counter_t;

function automatic int counter_addr(counter_t c, int i);
  if (c <= C_RX_RESTART) return R_RX_BASE + R_RX_STRIDE * i + 4 * (int'(c) - int'(C_RX_DELIVERED));
  if (c <= C_TX_FLOW_DOWN) return R_TX_BASE + R_TX_STRIDE * i + 4 * (int'(c) - int'(C_TX_SENT));
  return R_LINK_BASE + R_LINK_STRIDE * i + 4 * (int'(c) - int'(C_LINK_SENT));
endfunction

// -----------------------------------------------------------------------------
// APB4 master
// -----------------------------------------------------------------------------
class fab_apb;
  virtual ick_fab_if vif;
  string             name;
  int                timeout;
  semaphore          lock;
  longint            started_at;

  function new(virtual ick_fab_if vif, string name);
    this.vif  = vif;
    this.name = name;
    timeout   = 2000;
    lock      = new(1);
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

  // Returns done = 0 when presetn fell during the transfer
  task transfer(bit write, int addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit err, output bit done);
    int waited = 0;
    lock.get();
    done  = 0;
    rdata = 0;
    err   = 0;
    @(posedge vif.pclk);
    started_at  = now;
    vif.psel    <= 1;
    vif.penable <= 0;
    vif.pwrite  <= write;
    vif.paddr   <= 16'(addr);
    vif.pwdata  <= wdata;
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'($urandom_range(7));
    @(posedge vif.pclk);
    vif.penable <= 1;
    // PREADY is read at the falling edge, before the rising edge that ends
    // the transfer
    forever begin
      @(negedge vif.pclk);
      if (!vif.presetn) break;
      if (vif.pready === 1'b1) begin
        rdata = vif.prdata;
        err   = vif.pslverr;
        done  = 1;
        break;
      end
      if (++waited > timeout) begin
        fail(name, $sformatf("no PREADY at %04h", addr));
        break;
      end
    end
    @(posedge vif.pclk);
    idle();
    lock.put();
  endtask

  task write(int addr, bit [31:0] data, input bit expect_error = 0);
    bit [31:0] rdata;
    bit err;
    bit done;
    transfer(1, addr, data, 4'hf, rdata, err, done);
    if (done && err != expect_error)
      fail(name, $sformatf("write %04h = %08h: PSLVERR %0d, expected %0d", addr, data, err, expect_error));
  endtask

  task read(int addr, output bit [31:0] data, input bit expect_error = 0);
    bit err;
    bit done;
    transfer(0, addr, 0, 0, data, err, done);
    if (done && err != expect_error)
      fail(name, $sformatf("read %04h: PSLVERR %0d, expected %0d", addr, err, expect_error));
  endtask
endclass

// -----------------------------------------------------------------------------
// One block under test at its ports
// -----------------------------------------------------------------------------
// The port agent plays the upstream scheduler, the consumer and the link
// layer of one block. It samples every port at the rising edge, hands each
// handshake to the fabric, the scoreboard and the reference model, and then
// drives the inputs for the next cycle with nonblocking assignments.
typedef class fab_model;

typedef struct {
  int        dest;
  bit        eop;
  bit [31:0] data;
  bit        credit;
} tx_cell_t;

class fab_port;
  virtual ick_fab_if vif;
  string             name;
  fab_cfg            cfg;
  fab_fabric         fabric;
  fab_scoreboard     sb;
  fab_model          model;
  fab_apb            apb;
  fab_traffic        traffic;
  int                end_id;

  // upstream
  int                credits     [NN];
  int                queued      [NN];
  int                next_index  [NN];
  int                reported    [NN];
  bit                lane_busy   [LANES];
  tx_cell_t          lane_cell   [LANES];
  real               p_tx_valid;
  bit                send_without_credit;
  bit                use_credits;
  int                hot_dest;
  int                backlog_pointer;
  bit                hold_backlog;
  tx_cell_t          script      [$];

  // consumer and links
  real               p_rx_ready;
  bit                rx_stall;
  bit                rx_together;
  real               p_link_ready;
  bit                link_up     [MAX_LINKS];
  bit                in_offered  [MAX_LINKS];

  // what was sampled
  bit [31:0]         dest_up_prev;
  longint            tx_cycles;
  longint            tx_accept_cycles;
  longint            tx_lane_accepts;
  longint            rx_cells;
  longint            credit_pulses [NN];
  bit                in_reset;
  longint            out_since   [MAX_LINKS];
  word_t             out_last    [MAX_LINKS];
  bit                out_shown   [MAX_LINKS];
  longint            active_from;
  longint            hold_from;
  longint            hold_until;
  longint            stop_from;
  longint            stop_until;
  longint            stopped_at;
  longint            inactive_from;
  longint            inactive_until;

  function new(virtual ick_fab_if vif, string name, fab_cfg cfg, fab_fabric fabric,
               fab_scoreboard sb, int end_id);
    this.vif    = vif;
    this.name   = name;
    this.cfg    = cfg;
    this.fabric = fabric;
    this.sb     = sb;
    this.end_id = end_id;
    apb         = new(vif, {name, ".apb"});
    traffic     = new();
    p_tx_valid  = 1.0;
    p_rx_ready  = 1.0;
    rx_together = $test$plusargs("RX_LANES_TOGETHER");
    p_link_ready = 1.0;
    rx_stall    = 0;
    use_credits = 1;
    send_without_credit = 0;
    hot_dest    = -1;
    hold_backlog = 0;
    active_from  = -1;
    hold_from    = 0;
    hold_until   = 0;
    stop_from    = -1;
    stop_until   = -1;
    stopped_at   = -1;
    inactive_from  = -1;
    inactive_until = -1;
    foreach (out_shown[l]) out_shown[l] = 0;
    foreach (link_up[l]) begin
      link_up[l]    = 1;
      in_offered[l] = 0;
    end
    clear_upstream();
    tx_cycles        = 0;
    tx_accept_cycles = 0;
    tx_lane_accepts  = 0;
    rx_cells         = 0;
    foreach (next_index[d]) next_index[d] = 0;
    foreach (credit_pulses[d]) credit_pulses[d] = 0;
  endfunction

  function void clear_upstream();
    foreach (credits[d]) begin
      credits[d]  = 0;
      queued[d]   = 0;
      reported[d] = 0;
    end
    foreach (lane_busy[l]) lane_busy[l] = 0;
    dest_up_prev    = 0;
    backlog_pointer = 0;
  endfunction

  // The node is taken as active from a few cycles after the write that
  // enabled it, plus the quiet time. The write is served at a core cycle
  // inside the APB transfer that the testbench cannot see, so no link word is
  // offered between the earliest and the latest cycle the node can become
  // active.
  function bit active();
    return active_from >= 0 && now >= active_from;
  endfunction

  function bit in_held();
    return now >= hold_from && now < hold_until;
  endfunction

  // The node can stop being active at any cycle from the start of the write
  // that disables it to two cycles after its end, and its link registers are
  // empty from the cycle after that, or from the first fall of m_dest_up if
  // that comes first. It is surely not active from then until the quiet time
  // after the start of the write that enables it again.
  function bit stopping();
    return stop_from >= 0 && now >= stop_from && now <= stop_until;
  endfunction

  function bit surely_inactive();
    return inactive_from >= 0 && now >= inactive_from && now < inactive_until;
  endfunction

  function bit link_usable(int l);
    return link_up[l] && vif.link_up[l] && cfg.link_enable[l];
  endfunction

  function int backlog_of(int d);
    int n = queued[d];
    foreach (lane_busy[l]) if (lane_busy[l] && lane_cell[l].dest == d) n++;
    return (n > 16'hffff) ? 16'hffff : n;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample the edge
  // ---------------------------------------------------------------------------
  extern function void sample();
  extern function void discarded(int l, word_t w);
  extern function void drive();
endclass

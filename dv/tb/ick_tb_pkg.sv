// =============================================================================
// ick_tb_pkg.sv : ick_tm testbench classes and reference model
// =============================================================================
package ick_tb_pkg;

  // ---------------------------------------------------------------------------
  // Fixed geometry
  // ---------------------------------------------------------------------------
  localparam int NP        = 16;
  localparam int NC        = 8;
  localparam int NQ        = NP * NC;
  localparam int NG        = NP * NC;
  localparam int MAX_LEN   = 36;
  localparam int LATENCY   = 5;
  localparam int PAUSE_D   = 1000;

  // ---------------------------------------------------------------------------
  // Geometry of the instance
  // ---------------------------------------------------------------------------
  // The fixed geometry bounds every array, and tb_top sets these from its
  // parameters before the environment is built.
  int num_ports   = NP;
  int num_classes = NC;
  int num_queues  = NQ;
  int num_groups  = NG;

  function automatic void set_geometry(int ports, int classes);
    if (ports < 1 || ports > NP || classes < 1 || classes > NC)
      $fatal(1, "%0d ports and %0d classes do not fit the testbench's %0d and %0d", ports, classes, NP, NC);
    num_ports   = ports;
    num_classes = classes;
    num_queues  = ports * classes;
    num_groups  = ports * classes;
  endfunction

  function automatic bit full_geometry();
    return num_ports == NP && num_classes == NC;
  endfunction

  // Queues and groups are numbered by multiplying, never by joining the port
  // and class fields, because with one class the class field is still one bit.
  function automatic int queue_of(int port, int cls);
    return port * num_classes + cls;
  endfunction

  function automatic int group_of(int src, int prio);
    return src * num_classes + prio;
  endfunction

  function automatic bit [15:0] all_ports();
    return 16'((32'd1 << num_ports) - 1);
  endfunction

  function automatic bit [7:0] all_classes();
    return 8'((32'd1 << num_classes) - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Causes and policies
  // ---------------------------------------------------------------------------
  localparam int C_ADMIT    = 0;
  localparam int C_INVALID  = 1;
  localparam int C_BUFFER   = 2;
  localparam int C_DESC     = 3;
  localparam int C_INGRESS  = 4;
  localparam int C_HEADROOM = 5;
  localparam int C_QUEUE    = 6;
  localparam int C_SHARED   = 7;
  localparam int C_LANE     = 8;
  localparam int CAUSE_W    = 4;

  localparam int P_SHARING   = 0;
  localparam int P_PARTITION = 1;
  localparam int P_MAXLEN    = 2;
  localparam int P_MINALLOC  = 3;
  localparam int P_DYNAMIC   = 4;

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam int R_ID              = 'h0000;
  localparam int R_STATUS          = 'h0004;
  localparam int R_CONTROL         = 'h0008;
  localparam int R_ERROR           = 'h000C;
  localparam int R_CREDIT_OVERFLOW = 'h0010;
  localparam int R_FREE_CELLS      = 'h0020;
  localparam int R_BUFFER_USED     = 'h0024;
  localparam int R_SHARED_USED     = 'h0028;
  localparam int R_HEADROOM_USED   = 'h002C;
  localparam int R_DESC_USED       = 'h0030;
  localparam int R_INVALID_COUNT   = 'h0034;
  localparam int R_BUFFER_WM       = 'h0040;
  localparam int R_SHARED_WM       = 'h0044;
  localparam int R_HEADROOM_WM     = 'h0048;
  localparam int R_DESC_WM         = 'h004C;
  localparam int R_SHARED_SIZE     = 'h0100;
  localparam int R_HEADROOM_SIZE   = 'h0104;
  localparam int R_DESC_RESERVE    = 'h0108;
  localparam int R_LOSSLESS        = 'h010C;
  localparam int R_SHARED_XOFF_M   = 'h0110;
  localparam int R_SHARED_XON_M    = 'h0114;
  localparam int R_DESC_XOFF_M     = 'h0118;
  localparam int R_DESC_XON_M      = 'h011C;
  localparam int R_GROUP_LIMIT     = 'h0200;
  localparam int R_HEADROOM_LIMIT  = 'h0204;
  localparam int R_XOFF            = 'h0208;
  localparam int R_XON             = 'h020C;
  localparam int R_CREDIT_LIMIT    = 'h0300;
  localparam int R_POLICY          = 'h1000;
  localparam int R_MIN             = 'h1004;
  localparam int R_MAX             = 'h1008;
  localparam int R_SCHED           = 'h100C;
  localparam int R_QUEUE_COUNT     = 'h2000;
  localparam int R_QUEUE_WM        = 'h2400;
  localparam int R_GROUP_WM        = 'h2800;
  localparam int R_PAUSE_STATE     = 'h2C00;
  localparam int R_DROP_COUNT      = 'h4000;
  localparam int DROP_STRIDE       = 'h40;
  localparam int ID_VALUE          = 32'h49434B01;

  function automatic int popcount16(bit [15:0] v);
    int n = 0;
    for (int i = 0; i < 16; i++) n += v[i];
    return n;
  endfunction

  function automatic int clog2(longint v);
    int n = 0;
    while ((64'd1 << n) < v) n++;
    return n;
  endfunction

  // Initialization bound of the specification, in cycles after rst_n rises
  function automatic int init_bound_of(int num_cells, int desc_per_pool);
    return (num_cells > desc_per_pool ? num_cells : desc_per_pool) / 2 + 64;
  endfunction

  // ---------------------------------------------------------------------------
  // Size parameters of the instance
  // ---------------------------------------------------------------------------
  class ick_sizes;
    int num_cells;
    int desc_per_pool;
    int count_w;
    int dcount_w;
    int usable_descs;
    int init_bound;

    function new(int num_cells, int desc_per_pool);
      this.num_cells     = num_cells;
      this.desc_per_pool = desc_per_pool;
      count_w            = clog2(num_cells) + 1;
      dcount_w           = clog2(2 * desc_per_pool) + 1;
      usable_descs       = 2 * desc_per_pool - 4 * num_queues;
      init_bound         = init_bound_of(num_cells, desc_per_pool);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Shadowed admission and lossless settings
  // ---------------------------------------------------------------------------
  class ick_cfg;
    int policy [NQ];
    int alpha  [NQ];
    int min_q  [NQ];
    int max_q  [NQ];
    int shared_size;
    int headroom_size;
    int desc_reserve;
    bit [7:0] lossless;
    int shared_xoff_margin;
    int shared_xon_margin;
    int desc_xoff_margin;
    int desc_xon_margin;
    int group_limit    [NC];
    int headroom_limit [NC];
    int xoff           [NC];
    int xon            [NC];

    function new(int num_cells);
      foreach (policy[q]) begin
        policy[q] = 0;
        alpha[q]  = 2;
        min_q[q]  = 0;
        max_q[q]  = num_cells;
      end
      shared_size        = num_cells;
      headroom_size      = 0;
      desc_reserve       = 0;
      lossless           = 0;
      shared_xoff_margin = 0;
      shared_xon_margin  = 0;
      desc_xoff_margin   = 0;
      desc_xon_margin    = 0;
      foreach (group_limit[r]) begin
        group_limit[r]    = num_cells;
        headroom_limit[r] = 0;
        xoff[r]           = num_cells;
        xon[r]            = num_cells;
      end
    endfunction

    function ick_cfg copy();
      ick_cfg c = new(0);
      c.policy             = policy;
      c.alpha              = alpha;
      c.min_q              = min_q;
      c.max_q              = max_q;
      c.shared_size        = shared_size;
      c.headroom_size      = headroom_size;
      c.desc_reserve       = desc_reserve;
      c.lossless           = lossless;
      c.shared_xoff_margin = shared_xoff_margin;
      c.shared_xon_margin  = shared_xon_margin;
      c.desc_xoff_margin   = desc_xoff_margin;
      c.desc_xon_margin    = desc_xon_margin;
      c.group_limit        = group_limit;
      c.headroom_limit     = headroom_limit;
      c.xoff               = xoff;
      c.xon                = xon;
      return c;
    endfunction

    function bit same(ick_cfg o);
      if (shared_size != o.shared_size || headroom_size != o.headroom_size ||
          desc_reserve != o.desc_reserve || lossless != o.lossless ||
          shared_xoff_margin != o.shared_xoff_margin || shared_xon_margin != o.shared_xon_margin ||
          desc_xoff_margin != o.desc_xoff_margin || desc_xon_margin != o.desc_xon_margin)
        return 0;
      foreach (policy[q])
        if (policy[q] != o.policy[q] || alpha[q] != o.alpha[q] || min_q[q] != o.min_q[q] ||
            max_q[q] != o.max_q[q])
          return 0;
      foreach (xoff[r])
        if (group_limit[r] != o.group_limit[r] || headroom_limit[r] != o.headroom_limit[r] ||
            xoff[r] != o.xoff[r] || xon[r] != o.xon[r])
          return 0;
      return 1;
    endfunction

    // Section 9.2 fit check
    function longint fit_sum();
      longint sum = longint'(shared_size) + headroom_size;
      for (int q = 0; q < num_queues; q++) begin
        if (policy[q] == P_MINALLOC || policy[q] == P_DYNAMIC) sum += min_q[q];
        if (policy[q] == P_PARTITION) sum += max_q[q];
      end
      return sum;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Packet descriptor with its expected fate
  // ---------------------------------------------------------------------------
  class ick_pkt;
    int        id;
    bit [15:0] tag;
    int        len;
    bit [15:0] dest;
    int        cls;
    int        src;
    int        prio;
    int        lane;

    longint    accept_cycle;
    bit        invalid;
    bit [15:0] admit;
    int        cause [NP];
    bit        lossless;
    bit        headroom;
    int        group;
    int        copies;
    int        cells [$];
    longint    done_cycle;
    bit        complete;
    int        copies_left;

    function new(int len = 1, bit [15:0] dest = 1, int cls = 0, int src = 0, int prio = 0);
      this.len  = len;
      this.dest = dest;
      this.cls  = cls;
      this.src  = src;
      this.prio = prio;
      lane      = -1;
    endfunction

    function string show();
      return $sformatf("pkt %0d tag %0h len %0d dest %04h class %0d src %0d prio %0d",
                       id, tag, len, dest, cls, src, prio);
    endfunction
  endclass

  `include "ick_model.sv"
  `include "ick_env.sv"
  `include "ick_tests.sv"

endpackage

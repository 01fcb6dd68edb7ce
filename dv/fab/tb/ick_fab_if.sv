// =============================================================================
// ick_fab_if.sv : testbench view of the ick_fab pins
// =============================================================================
// Fields have the product widths, which every testbench build uses, so the
// packed lane and link arrays connect to the flat buses of the block as they
// are, lane 0 and link 0 in the low bits.
interface ick_fab_if (
    input logic clk,
    input logic pclk
);

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  logic                  rst_n;
  logic                  presetn;

  // ---------------------------------------------------------------------------
  // Transmit lanes, credits and backlog
  // ---------------------------------------------------------------------------
  logic [1:0]            tx_valid;
  logic [1:0]            tx_ready;
  logic [1:0][4:0]       tx_dest;
  logic [1:0]            tx_eop;
  logic [1:0][31:0]      tx_data;

  logic [31:0]           credit;
  logic [31:0]           dest_up;

  logic                  backlog_valid;
  logic [4:0]            backlog_dest;
  logic [15:0]           backlog_cells;

  // ---------------------------------------------------------------------------
  // Fabric links
  // ---------------------------------------------------------------------------
  logic [3:0]            out_valid;
  logic [3:0]            out_ready;
  logic [3:0][60:0]      out_word;
  logic [3:0]            link_up;

  logic [3:0]            in_valid;
  logic [3:0]            in_ready;
  logic [3:0][60:0]      in_word;
  logic [3:0]            in_error;

  // ---------------------------------------------------------------------------
  // Receive lanes
  // ---------------------------------------------------------------------------
  logic [1:0]            rx_valid;
  logic [1:0]            rx_ready;
  logic [1:0][4:0]       rx_src;
  logic [1:0]            rx_eop;
  logic [1:0][31:0]      rx_data;

  // ---------------------------------------------------------------------------
  // APB4
  // ---------------------------------------------------------------------------
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [15:0]           paddr;
  logic [31:0]           pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic [31:0]           prdata;
  logic                  pready;
  logic                  pslverr;

endinterface

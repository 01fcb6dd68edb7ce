// =============================================================================
// ick_fab_registers_config.v : configuration, status and sticky errors
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_registers_config #(
    `include "ick_fab_params.vh"
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     access_valid,
    input  wire                                     access_write,
    input  wire [          `ICK_FAB_APB_ADDR_W-1:0] access_addr,
    input  wire [                             31:0] access_wdata,
    input  wire [                             31:0] access_wmask,
    output wire                                     resp_hit,
    output wire                                     resp_refused,
    output wire [                             31:0] resp_data,
    input  wire [                              2:0] error_event,
    output wire [                       NODE_W-1:0] cfg_node_id,
    output wire                                     cfg_node_enable,
    output wire [                    NUM_NODES-1:0] cfg_peer_enable,
    output wire [                    NUM_LINKS-1:0] cfg_link_enable,
    output wire [                    QUANTUM_W-1:0] cfg_quantum,
    output wire [           NUM_NODES*WEIGHT_W-1:0] cfg_weight,
    output wire [                       RATE_W-1:0] cfg_rate,
    output wire [                      DEPTH_W-1:0] cfg_bucket_depth,
    output wire [                       TIME_W-1:0] cfg_loss_timeout,
    output wire [                       TIME_W-1:0] cfg_quiet_time,
    output wire [                       TIME_W-1:0] cfg_refresh_period,
    output wire [                      COUNT_W-1:0] cfg_status_step,
    input  wire                                     node_active,
    input  wire [                    NUM_LINKS-1:0] link_up,
    input  wire [NUM_NODES*`ICK_FAB_TX_STATE_W-1:0] tx_flow_state,
    input  wire [                    NUM_NODES-1:0] rx_flow_up
);

  localparam TX_STATE_W = `ICK_FAB_TX_STATE_W;
  localparam FLOW_WORDS = (NUM_NODES + 15) / 16;
  localparam FLOW_INDEX_W = (FLOW_WORDS > 1) ? $clog2(FLOW_WORDS) : 1;
  localparam FLOW_BITS = (1 << FLOW_INDEX_W) * 32;
  localparam WORD_W = 6;
  localparam BLOCK_W = 2;

  localparam [31:0] ID_VALUE = 32'h49434602;

  // Reset values
  localparam [QUANTUM_W-1:0] QUANTUM_RESET = 8;
  localparam [RATE_W-1:0] RATE_RESET = 512;
  localparam [DEPTH_W-1:0] DEPTH_RESET = 64;
  localparam [TIME_W-1:0] LOSS_TIMEOUT_RESET = 4096;
  localparam [TIME_W-1:0] QUIET_TIME_RESET = 4096;
  localparam [TIME_W-1:0] REFRESH_RESET = 1024;
  localparam [COUNT_W-1:0] STEP_RESET = 32;
  localparam [WEIGHT_W-1:0] WEIGHT_RESET = 1;

  // Field limits
  localparam [QUANTUM_W-1:0] QUANTUM_MIN = 4;
  localparam [RATE_W-1:0] RATE_MAX = 512;
  localparam [TIME_W-1:0] REFRESH_MIN = 64;

  // Blocks by address bits [9:8]
  localparam [BLOCK_W-1:0] BLOCK_STATUS = 2'd0;
  localparam [BLOCK_W-1:0] BLOCK_CONFIG = 2'd1;
  localparam [BLOCK_W-1:0] BLOCK_WEIGHT = 2'd2;

  // Status words, by address bits [7:2]
  localparam [WORD_W-1:0] WORD_ID = 6'd0;
  localparam [WORD_W-1:0] WORD_STATUS = 6'd1;
  localparam [WORD_W-1:0] WORD_ERROR = 6'd2;
  localparam [WORD_W-1:0] WORD_LINK_UP = 6'd4;
  localparam [WORD_W-1:0] WORD_RX_FLOW_UP = 6'd5;
  localparam [WORD_W-1:0] WORD_TX_FLOW_STATE = 6'd6;
  localparam [WORD_W-1:0] WORD_TX_FLOW_END = WORD_TX_FLOW_STATE + FLOW_WORDS[WORD_W-1:0];
  localparam [WORD_W-1:0] WEIGHT_WORDS = NUM_NODES[WORD_W-1:0];

  // Configuration words, by address bits [7:2]
  localparam [WORD_W-1:0] WORD_NODE_CONTROL = 6'd0;
  localparam [WORD_W-1:0] WORD_NODE_ID = 6'd1;
  localparam [WORD_W-1:0] WORD_PEER_ENABLE = 6'd2;
  localparam [WORD_W-1:0] WORD_LINK_ENABLE = 6'd3;
  localparam [WORD_W-1:0] WORD_QUANTUM = 6'd4;
  localparam [WORD_W-1:0] WORD_RATE = 6'd5;
  localparam [WORD_W-1:0] WORD_BUCKET_DEPTH = 6'd6;
  localparam [WORD_W-1:0] WORD_LOSS_TIMEOUT = 6'd7;
  localparam [WORD_W-1:0] WORD_QUIET_TIME = 6'd8;
  localparam [WORD_W-1:0] WORD_REFRESH_PERIOD = 6'd9;
  localparam [WORD_W-1:0] WORD_STATUS_STEP = 6'd10;

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  wire [WORD_W-1:0] word = access_addr[7:2];
  wire [BLOCK_W-1:0] block = access_addr[9:8];
  wire low_page = (access_addr[15:10] == 6'd0) && (access_addr[1:0] == 2'b00);

  wire status_mapped = (word == WORD_ID) || (word == WORD_STATUS) || (word == WORD_ERROR) ||
                       (word == WORD_LINK_UP) || (word == WORD_RX_FLOW_UP) ||
                       ((word >= WORD_TX_FLOW_STATE) && (word < WORD_TX_FLOW_END));
  wire config_mapped = (word <= WORD_STATUS_STEP);
  wire weight_mapped = (word < WEIGHT_WORDS);

  wire hit = low_page && (((block == BLOCK_STATUS) && status_mapped) ||
                          ((block == BLOCK_CONFIG) && config_mapped) ||
                          ((block == BLOCK_WEIGHT) && weight_mapped));

  reg decode_valid_reg;
  reg decode_write_reg;
  reg decode_hit_reg;
  reg [BLOCK_W-1:0] decode_block_reg;
  reg [WORD_W-1:0] decode_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      decode_valid_reg <= 1'b0;
      decode_write_reg <= 1'b0;
      decode_hit_reg   <= 1'b0;
      decode_block_reg <= BLOCK_STATUS;
      decode_word_reg  <= {WORD_W{1'b0}};
    end else begin
      decode_valid_reg <= access_valid;
      if (access_valid) begin
        decode_write_reg <= access_write;
        decode_hit_reg   <= hit;
        decode_block_reg <= block;
        decode_word_reg  <= word;
      end
    end
  end

  wire write_go = decode_valid_reg && decode_hit_reg && decode_write_reg;
  wire write_status = write_go && (decode_block_reg == BLOCK_STATUS);
  wire write_config = write_go && (decode_block_reg == BLOCK_CONFIG);
  wire write_weight = write_go && (decode_block_reg == BLOCK_WEIGHT);

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  reg node_enable_reg;
  reg [NODE_W-1:0] node_id_reg;
  reg [NUM_NODES-1:0] peer_enable_reg;
  reg [NUM_LINKS-1:0] link_enable_reg;
  reg [QUANTUM_W-1:0] quantum_reg;
  reg [RATE_W-1:0] rate_reg;
  reg [DEPTH_W-1:0] bucket_depth_reg;
  reg [TIME_W-1:0] loss_timeout_reg;
  reg [TIME_W-1:0] quiet_time_reg;
  reg [TIME_W-1:0] refresh_period_reg;
  reg [COUNT_W-1:0] status_step_reg;

  // The addressed word after the byte strobes, checked before it is written.
  // Only PEER_ENABLE reaches above bit 15, and only at 32 nodes.
  reg [31:0] config_word;
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] merged = (config_word & ~access_wmask) | (access_wdata & access_wmask);
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    config_word = 32'd0;
    case (decode_word_reg)
      WORD_NODE_CONTROL:   config_word[0] = node_enable_reg;
      WORD_NODE_ID:        config_word[NODE_W-1:0] = node_id_reg;
      WORD_PEER_ENABLE:    config_word[NUM_NODES-1:0] = peer_enable_reg;
      WORD_LINK_ENABLE:    config_word[NUM_LINKS-1:0] = link_enable_reg;
      WORD_QUANTUM:        config_word[QUANTUM_W-1:0] = quantum_reg;
      WORD_RATE:           config_word[RATE_W-1:0] = rate_reg;
      WORD_BUCKET_DEPTH:   config_word[DEPTH_W-1:0] = bucket_depth_reg;
      WORD_LOSS_TIMEOUT:   config_word[TIME_W-1:0] = loss_timeout_reg;
      WORD_QUIET_TIME:     config_word[TIME_W-1:0] = quiet_time_reg;
      WORD_REFRESH_PERIOD: config_word[TIME_W-1:0] = refresh_period_reg;
      WORD_STATUS_STEP:    config_word[COUNT_W-1:0] = status_step_reg;
      default:             config_word = 32'd0;
    endcase
  end

  reg refused;

  always @(*) begin
    case (decode_word_reg)
      WORD_NODE_ID:        refused = node_enable_reg;
      WORD_QUANTUM:        refused = (merged[QUANTUM_W-1:0] < QUANTUM_MIN);
      WORD_RATE:           refused = (merged[RATE_W-1:0] > RATE_MAX);
      WORD_REFRESH_PERIOD: refused = (merged[TIME_W-1:0] < REFRESH_MIN);
      WORD_STATUS_STEP:    refused = (merged[COUNT_W-1:0] == {COUNT_W{1'b0}});
      default:             refused = 1'b0;
    endcase
  end

  wire config_go = write_config && !refused;

  always @(posedge clk) begin
    if (!rst_n) begin
      node_enable_reg    <= 1'b0;
      node_id_reg        <= {NODE_W{1'b0}};
      peer_enable_reg    <= {NUM_NODES{1'b1}};
      link_enable_reg    <= {NUM_LINKS{1'b1}};
      quantum_reg        <= QUANTUM_RESET;
      rate_reg           <= RATE_RESET;
      bucket_depth_reg   <= DEPTH_RESET;
      loss_timeout_reg   <= LOSS_TIMEOUT_RESET;
      quiet_time_reg     <= QUIET_TIME_RESET;
      refresh_period_reg <= REFRESH_RESET;
      status_step_reg    <= STEP_RESET;
    end else if (config_go) begin
      case (decode_word_reg)
        WORD_NODE_CONTROL:   node_enable_reg <= merged[0];
        WORD_NODE_ID:        node_id_reg <= merged[NODE_W-1:0];
        WORD_PEER_ENABLE:    peer_enable_reg <= merged[NUM_NODES-1:0];
        WORD_LINK_ENABLE:    link_enable_reg <= merged[NUM_LINKS-1:0];
        WORD_QUANTUM:        quantum_reg <= merged[QUANTUM_W-1:0];
        WORD_RATE:           rate_reg <= merged[RATE_W-1:0];
        WORD_BUCKET_DEPTH:   bucket_depth_reg <= merged[DEPTH_W-1:0];
        WORD_LOSS_TIMEOUT:   loss_timeout_reg <= merged[TIME_W-1:0];
        WORD_QUIET_TIME:     quiet_time_reg <= merged[TIME_W-1:0];
        WORD_REFRESH_PERIOD: refresh_period_reg <= merged[TIME_W-1:0];
        WORD_STATUS_STEP:    status_step_reg <= merged[COUNT_W-1:0];
        default:             ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Weights per source
  // ---------------------------------------------------------------------------
  wire [WEIGHT_W-1:0] weight_mask = access_wmask[WEIGHT_W-1:0];
  wire [WEIGHT_W-1:0] weight_data = access_wdata[WEIGHT_W-1:0];

  genvar node;
  generate
    for (node = 0; node < NUM_NODES; node = node + 1) begin : g_weight
      reg [WEIGHT_W-1:0] weight_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          weight_reg <= WEIGHT_RESET;
        end else if (write_weight && (decode_word_reg == node)) begin
          weight_reg <= (weight_reg & ~weight_mask) | (weight_data & weight_mask);
        end
      end

      assign cfg_weight[node*WEIGHT_W+:WEIGHT_W] = weight_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sticky errors
  // ---------------------------------------------------------------------------
  // An event in the cycle of the clearing write keeps its flag set.
  reg [2:0] error_reg;
  wire [2:0] error_clear = (write_status && (decode_word_reg == WORD_ERROR)) ?
      (access_wdata[2:0] & access_wmask[2:0]) : 3'b000;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_reg <= 3'b000;
    end else begin
      error_reg <= (error_reg & ~error_clear) | error_event;
    end
  end

  // ---------------------------------------------------------------------------
  // Status inputs
  // ---------------------------------------------------------------------------
  reg                            node_active_reg;
  reg [           NUM_LINKS-1:0] link_up_reg;
  reg [NUM_NODES*TX_STATE_W-1:0] tx_flow_state_reg;
  reg [           NUM_NODES-1:0] rx_flow_up_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      node_active_reg   <= 1'b0;
      link_up_reg       <= {NUM_LINKS{1'b0}};
      tx_flow_state_reg <= {(NUM_NODES * TX_STATE_W) {1'b0}};
      rx_flow_up_reg    <= {NUM_NODES{1'b0}};
    end else begin
      node_active_reg   <= node_active;
      link_up_reg       <= link_up;
      tx_flow_state_reg <= tx_flow_state;
      rx_flow_up_reg    <= rx_flow_up;
    end
  end

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  wire [FLOW_BITS-1:0] flow_words = {
    {(FLOW_BITS - NUM_NODES * TX_STATE_W) {1'b0}}, tx_flow_state_reg
  };
  wire [FLOW_INDEX_W-1:0] flow_index = decode_word_reg[FLOW_INDEX_W-1:0] -
      WORD_TX_FLOW_STATE[FLOW_INDEX_W-1:0];

  reg [31:0] status_word;
  reg [31:0] weight_word;

  always @(*) begin
    status_word = 32'd0;
    case (decode_word_reg)
      WORD_ID:         status_word = ID_VALUE;
      WORD_STATUS:     status_word[1:0] = {node_enable_reg, node_active_reg};
      WORD_ERROR:      status_word[2:0] = error_reg;
      WORD_LINK_UP:    status_word[NUM_LINKS-1:0] = link_up_reg;
      WORD_RX_FLOW_UP: status_word[NUM_NODES-1:0] = rx_flow_up_reg;
      default:         status_word = flow_words[flow_index*32+:32];
    endcase
  end

  always @(*) begin
    weight_word = 32'd0;
    weight_word[WEIGHT_W-1:0] = cfg_weight[decode_word_reg[NODE_W-1:0]*WEIGHT_W+:WEIGHT_W];
  end

  // ---------------------------------------------------------------------------
  // Access response
  // ---------------------------------------------------------------------------
  reg        resp_hit_reg;
  reg        resp_refused_reg;
  reg [31:0] resp_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_hit_reg     <= 1'b0;
      resp_refused_reg <= 1'b0;
      resp_data_reg    <= 32'd0;
    end else begin
      resp_hit_reg     <= decode_valid_reg && decode_hit_reg;
      resp_refused_reg <= write_config && refused;
      if (!decode_valid_reg || !decode_hit_reg || decode_write_reg) resp_data_reg <= 32'd0;
      else if (decode_block_reg == BLOCK_STATUS) resp_data_reg <= status_word;
      else if (decode_block_reg == BLOCK_CONFIG) resp_data_reg <= config_word;
      else resp_data_reg <= weight_word;
    end
  end

  assign resp_hit           = resp_hit_reg;
  assign resp_refused       = resp_refused_reg;
  assign resp_data          = resp_data_reg;
  assign cfg_node_id        = node_id_reg;
  assign cfg_node_enable    = node_enable_reg;
  assign cfg_peer_enable    = peer_enable_reg;
  assign cfg_link_enable    = link_enable_reg;
  assign cfg_quantum        = quantum_reg;
  assign cfg_rate           = rate_reg;
  assign cfg_bucket_depth   = bucket_depth_reg;
  assign cfg_loss_timeout   = loss_timeout_reg;
  assign cfg_quiet_time     = quiet_time_reg;
  assign cfg_refresh_period = refresh_period_reg;
  assign cfg_status_step    = status_step_reg;

endmodule

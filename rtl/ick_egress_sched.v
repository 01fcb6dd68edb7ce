// =============================================================================
// ick_egress_sched.v : per-port strict priority and DWRR queue pick
// =============================================================================
`include "ick_defs.vh"

module ick_egress_sched #(
    `include "ick_params.vh"
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [  NUM_CLASSES*LEVEL_W-1:0] cfg_level,
    input  wire [NUM_CLASSES*QUANTUM_W-1:0] cfg_quantum,
    input  wire [          NUM_CLASSES-1:0] q_ready,
    input  wire                             pick_enable,
    output wire                             pick_valid,
    output wire [              CLASS_W-1:0] pick_class,
    input  wire                             pick_grant,
    input  wire                             desc_valid,
    input  wire [                LEN_W-1:0] desc_length
);

  localparam NUM_LEVELS = 1 << LEVEL_W;
  localparam DEFICIT_W = `ICK_DEFICIT_W;
  localparam SETTLE_CYCLES = 4;
  localparam SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  integer                      class_index;
  integer                      level_index;

  // ===========================================================================
  // Scheduler state
  // ===========================================================================
  reg signed [  DEFICIT_W-1:0] deficit_reg      [0:NUM_CLASSES-1];
  reg        [    CLASS_W-1:0] pointer_reg      [ 0:NUM_LEVELS-1];
  reg                          pick_valid_reg;
  reg        [    CLASS_W-1:0] pick_class_reg;
  reg        [    LEVEL_W-1:0] pick_level_reg;
  reg                          refresh_reg;
  reg        [NUM_CLASSES-1:0] refresh_mask_reg;

  // ===========================================================================
  // Step qualification
  // ===========================================================================
  // The queue manager holds a removed queue's q_ready low until the fourth
  // cycle after the removal while it refills the head. A step is therefore
  // taken only once that many cycles have passed, so the deficit round robin
  // never sees the served queue as empty. The cycle after a refresh step is
  // skipped while the deficits are updated.
  reg        [   SETTLE_W-1:0] settle_reg;
  wire                         settled;
  wire                         step;

  assign settled = settle_reg == {SETTLE_W{1'b0}};
  assign step    = pick_enable && settled && !pick_valid_reg && !refresh_reg;

  always @(posedge clk) begin
    if (!rst_n) settle_reg <= {SETTLE_W{1'b0}};
    else if (pick_grant) settle_reg <= SETTLE_CYCLES[SETTLE_W-1:0];
    else if (!settled) settle_reg <= settle_reg - 1'b1;
  end

  // ===========================================================================
  // Lowest level with a ready queue
  // ===========================================================================
  reg [ NUM_LEVELS-1:0] level_ready;
  reg [    LEVEL_W-1:0] top_level;
  reg [NUM_CLASSES-1:0] top_mask;

  always @* begin
    level_ready = {NUM_LEVELS{1'b0}};
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
      if (q_ready[class_index]) begin
        level_ready[cfg_level[class_index*LEVEL_W+:LEVEL_W]] = 1'b1;
      end
    end
  end

  always @* begin
    top_level = {LEVEL_W{1'b0}};
    for (level_index = NUM_LEVELS - 1; level_index >= 0; level_index = level_index - 1) begin
      if (level_ready[level_index]) top_level = level_index[LEVEL_W-1:0];
    end
  end

  always @* begin
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
      top_mask[class_index] = q_ready[class_index] &&
          (cfg_level[class_index*LEVEL_W+:LEVEL_W] == top_level);
    end
  end

  // ===========================================================================
  // Deficit round robin within the level
  // ===========================================================================
  reg  [  NUM_CLASSES-1:0] positive;
  reg  [  NUM_CLASSES-1:0] eligible;
  wire [      CLASS_W-1:0] level_pointer = pointer_reg[top_level];
  reg  [2*NUM_CLASSES-1:0] search;
  reg                      winner_found;
  reg  [      CLASS_W-1:0] winner;
  wire                     refresh = step && !winner_found && (|top_mask);

  always @* begin
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
      positive[class_index] = deficit_reg[class_index] > 0;
      eligible[class_index] = top_mask[class_index] && positive[class_index];
    end
  end

  // Classes at or after the pointer first, then the wrapped ones
  always @* begin
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
      search[class_index] = eligible[class_index] && (class_index >= level_pointer);
      search[NUM_CLASSES+class_index] = eligible[class_index] && (class_index < level_pointer);
    end
  end

  // The wrapped half is searched first so that a hit at or after the pointer
  // overrides it. Its entries stand for class_index, never for the low bits
  // of NUM_CLASSES + class_index, which differ when there is one class.
  always @* begin
    winner_found = 1'b0;
    winner       = {CLASS_W{1'b0}};
    for (class_index = NUM_CLASSES - 1; class_index >= 0; class_index = class_index - 1) begin
      if (search[NUM_CLASSES+class_index]) begin
        winner_found = 1'b1;
        winner       = class_index[CLASS_W-1:0];
      end
    end
    for (class_index = NUM_CLASSES - 1; class_index >= 0; class_index = class_index - 1) begin
      if (search[class_index]) begin
        winner_found = 1'b1;
        winner       = class_index[CLASS_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pick
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_class_reg <= {CLASS_W{1'b0}};
      pick_level_reg <= {LEVEL_W{1'b0}};
    end else begin
      if (step && winner_found) begin
        pick_valid_reg <= 1'b1;
        pick_class_reg <= winner;
        pick_level_reg <= top_level;
      end else if (pick_grant) begin
        pick_valid_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deficits and level pointers
  // ---------------------------------------------------------------------------
  // A refresh is applied in the cycle after its step, to keep the level
  // selection off the deficit adders.
  always @(posedge clk) begin
    if (!rst_n) begin
      refresh_reg      <= 1'b0;
      refresh_mask_reg <= {NUM_CLASSES{1'b0}};
    end else begin
      refresh_reg      <= refresh;
      refresh_mask_reg <= top_mask;
    end
  end

  // ===========================================================================
  // Refill quanta
  // ===========================================================================
  // A quantum of 0 refills as 1. Otherwise such a queue never turns positive,
  // and strict priority would keep its level chosen and starve the port.
  wire [NUM_CLASSES*QUANTUM_W-1:0] refill_quantum;

  genvar quantum_class;
  generate
    for (quantum_class = 0; quantum_class < NUM_CLASSES; quantum_class = quantum_class + 1) begin : g_quantum
      wire [QUANTUM_W-1:0] quantum = cfg_quantum[quantum_class*QUANTUM_W+:QUANTUM_W];
      assign refill_quantum[quantum_class*QUANTUM_W+:QUANTUM_W] =
          quantum | {{(QUANTUM_W - 1) {1'b0}}, quantum == {QUANTUM_W{1'b0}}};
    end
  endgenerate

  localparam LAST_CLASS_INDEX = NUM_CLASSES - 1;
  localparam [CLASS_W-1:0] LAST_CLASS = LAST_CLASS_INDEX[CLASS_W-1:0];

  wire signed [DEFICIT_W-1:0] picked_deficit = deficit_reg[pick_class_reg];
  wire signed [DEFICIT_W-1:0] charged_deficit = picked_deficit - $signed(
      {{(DEFICIT_W - LEN_W) {1'b0}}, desc_length}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
        deficit_reg[class_index] <= {DEFICIT_W{1'b0}};
      end
      for (level_index = 0; level_index < NUM_LEVELS; level_index = level_index + 1) begin
        pointer_reg[level_index] <= {CLASS_W{1'b0}};
      end
    end else if (desc_valid) begin
      deficit_reg[pick_class_reg] <= charged_deficit;
      if (charged_deficit > 0) pointer_reg[pick_level_reg] <= pick_class_reg;
      else if (pick_class_reg == LAST_CLASS) pointer_reg[pick_level_reg] <= {CLASS_W{1'b0}};
      else pointer_reg[pick_level_reg] <= pick_class_reg + 1'b1;
    end else if (refresh_reg) begin
      for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
        if (refresh_mask_reg[class_index]) begin
          deficit_reg[class_index] <= deficit_reg[class_index] + $signed(
              {{(DEFICIT_W - QUANTUM_W) {1'b0}}, refill_quantum[class_index*QUANTUM_W+:QUANTUM_W]});
        end
      end
    end
  end

  assign pick_valid = pick_valid_reg;
  assign pick_class = pick_class_reg;

endmodule

// =============================================================================
// ick_fab_credit_sched_checker.sv : bound assertions for the credit scheduler
// =============================================================================
`include "ick_fab_defs.vh"

module ick_fab_credit_sched_checker #(
    `include "ick_fab_params.vh"
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             node_active,
    input logic [               RATE_W-1:0] cfg_rate,
    input logic [              DEPTH_W-1:0] cfg_bucket_depth,
    input logic [       `ICK_FAB_LANES-1:0] free_valid,
    input logic [`ICK_FAB_LANES*NODE_W-1:0] free_src,
    input logic                             skip_valid,
    input logic [               NODE_W-1:0] skip_src,
    input logic                             restart_done,
    input logic [               NODE_W-1:0] restart_src_reg,
    input logic [              COUNT_W-1:0] flushed_expected_reg,
    input logic [            NUM_NODES-1:0] restart_reg,
    input logic [            NUM_NODES-1:0] rx_flow_up,
    input logic                             flush_valid,
    input logic [               NODE_W-1:0] flush_src,
    input logic                             sent_valid,
    input logic [               NODE_W-1:0] sent_src,
    input logic                             credit_msg_valid,
    input logic                             credit_msg_ready,
    input logic [               NODE_W-1:0] credit_msg_dest,
    input logic [              COUNT_W-1:0] credit_msg_limit,
    input logic [              COUNT_W-1:0] credit_msg_base,
    input logic                             credit_msg_ack,
    input logic                             credit_msg_resync,
    input logic                             pick_valid,
    input logic [               NODE_W-1:0] pick_src,
    input logic                             stage_valid_reg,
    input logic [               NODE_W-1:0] stage_src_reg,
    input logic [            QUANTUM_W-1:0] grant_cells,
    input logic [            QUANTUM_W-1:0] quantum_used,
    input logic [            NUM_NODES-1:0] eligible_reg,
    input logic [            NUM_NODES-1:0] positive,
    input logic [    NUM_NODES*COUNT_W-1:0] granted_reg,
    input logic [      NUM_NODES*OCC_W-1:0] room_reg
);

  localparam int TOKEN_W = DEPTH_W + `ICK_FAB_RATE_FRAC_W + 2;
  localparam int FULL_RATE = 2 << `ICK_FAB_RATE_FRAC_W;

  // ===========================================================================
  // Counts kept by the checker
  // ===========================================================================
  // Granted from the grant stage, freed from the release and skip ports
  logic [COUNT_W-1:0] granted[NUM_NODES];
  logic [COUNT_W-1:0] freed[NUM_NODES];
  logic [NUM_NODES-1:0] window_ok;
  logic [NUM_NODES-1:0] granted_match;
  logic [NUM_NODES-1:0] room_match;
  logic signed [TOKEN_W-1:0] bucket;
  logic signed [TOKEN_W-1:0] bucket_next;
  logic signed [TOKEN_W-1:0] bucket_limit;
  logic [RATE_W-1:0] rate_used;

  wire grant_valid = stage_valid_reg && (grant_cells != '0);

  always_comb begin
    for (int s = 0; s < NUM_NODES; s++) begin
      logic [COUNT_W-1:0] outstanding;
      outstanding = granted[s] - freed[s];
      window_ok[s] = outstanding <= COUNT_W'(WINDOW);
      granted_match[s] = granted_reg[s*COUNT_W+:COUNT_W] == granted[s];
      room_match[s] = COUNT_W'(room_reg[s*OCC_W+:OCC_W]) == (COUNT_W'(WINDOW) - outstanding);
    end
    rate_used = (cfg_rate > RATE_W'(FULL_RATE)) ? RATE_W'(FULL_RATE) : cfg_rate;
    bucket_limit = TOKEN_W'({cfg_bucket_depth, {`ICK_FAB_RATE_FRAC_W{1'b0}}});
    bucket_next = bucket - (grant_valid ? TOKEN_W'({grant_cells, {`ICK_FAB_RATE_FRAC_W{1'b0}}}) : '0) +
        TOKEN_W'(rate_used);
    if (bucket_next > bucket_limit) bucket_next = bucket_limit;
  end

  // The unit registers the frees on entry, so they are counted a cycle late
  logic [`ICK_FAB_LANES-1:0] free_seen;
  logic [`ICK_FAB_LANES*NODE_W-1:0] free_seen_src;
  logic skip_seen;
  logic [NODE_W-1:0] skip_seen_src;

  // The head of a flush report reaches the restart one cycle after the unit
  // registers it
  logic [COUNT_W-1:0] restart_head;

  always_ff @(posedge clk) begin
    restart_head <= flushed_expected_reg;
    free_seen <= rst_n ? free_valid : '0;
    free_seen_src <= free_src;
    skip_seen <= rst_n && skip_valid;
    skip_seen_src <= skip_src;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_NODES; s++) begin
        granted[s] <= '0;
        freed[s]   <= '0;
      end
      bucket <= '0;
    end else begin
      for (int s = 0; s < NUM_NODES; s++) begin
        logic [1:0] frees;
        frees = 2'(free_seen[0] && free_seen_src[0+:NODE_W] == NODE_W'(s)) +
            2'(free_seen[1] && free_seen_src[NODE_W+:NODE_W] == NODE_W'(s)) +
            2'(skip_seen && skip_seen_src == NODE_W'(s));
        // A restart sets FREED to the head the reorder unit reported
        if (restart_done && restart_src_reg == NODE_W'(s))
          freed[s] <= restart_head + COUNT_W'(frees);
        else freed[s] <= freed[s] + COUNT_W'(frees);
        if (grant_valid && stage_src_reg == NODE_W'(s))
          granted[s] <= granted[s] + COUNT_W'(grant_cells);
      end
      bucket <= bucket_next;
    end
  end

  // ===========================================================================
  // Window and counts
  // ===========================================================================
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) window_ok == '1)
  else $error("GRANTED - FREED above WINDOW for sources %h", ~window_ok);

  a_granted :
  assert property (@(posedge clk) disable iff (!rst_n) granted_match == '1)
  else $error("granted count differs from the grants for sources %h", ~granted_match);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) room_match == '1)
  else $error("room differs from WINDOW - (GRANTED - FREED) for sources %h", ~room_match);

  // ===========================================================================
  // Pick and grant stages
  // ===========================================================================
  a_pick_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> eligible_reg[pick_src] && positive[pick_src])
  else $error("source %0d picked while not a candidate", pick_src);

  a_pick_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && stage_valid_reg |-> pick_src != stage_src_reg)
  else $error("source %0d picked while in the grant stage", pick_src);

  a_grant_up :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> rx_flow_up[stage_src_reg])
  else $error("grant to source %0d whose flow is DOWN", stage_src_reg);

  a_grant_quantum :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant_cells <= quantum_used)
  else $error("grant of %0d cells above the quantum", grant_cells);

  a_quantum_floor :
  assert property (@(posedge clk) disable iff (!rst_n) quantum_used >= QUANTUM_W'(4));

  // A bucket kept here from the configuration alone must cover every grant,
  // which bounds the cells over any interval by rate and depth
  a_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> TOKEN_W'({grant_cells, {`ICK_FAB_RATE_FRAC_W{1'b0}}}) <= bucket)
  else $error("grant of %0d cells with %0d tokens", grant_cells, bucket);

  // ===========================================================================
  // CREDIT output
  // ===========================================================================
  // A CREDIT is withdrawn without ready only when the node stops being active
  a_credit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_msg_valid && !credit_msg_ready && node_active |=> credit_msg_valid && $stable(
      credit_msg_dest
  ) && $stable(
      credit_msg_limit
  ) && $stable(
      credit_msg_base
  ) && $stable(
      credit_msg_ack
  ) && $stable(
      credit_msg_resync
  ))
  else $error("CREDIT changed or withdrawn before ready");

  a_credit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !node_active |=> !credit_msg_valid)
  else $error("CREDIT held or chosen while the node is not active");

  a_credit_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_msg_valid |-> !(credit_msg_ack && credit_msg_resync))
  else $error("CREDIT with both ACK and RESYNC");

  a_credit_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_msg_valid && !credit_msg_ack |-> credit_msg_base == '0)
  else $error("BASE set in a CREDIT without ACK");

  logic [NUM_NODES-1:0] up_before;

  logic [NUM_NODES-1:0] restart_before;

  always_ff @(posedge clk) begin
    up_before <= rx_flow_up;
    restart_before <= restart_reg;
  end

  a_resync_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!credit_msg_valid || credit_msg_ready) ##1 (credit_msg_valid && credit_msg_resync) |->
      !up_before[credit_msg_dest])
  else $error("RESYNC chosen for source %0d whose flow is UP", credit_msg_dest);

  // ===========================================================================
  // Flow state
  // ===========================================================================
  genvar source;
  generate
    for (source = 0; source < NUM_NODES; source = source + 1) begin : g_source
      a_up_by_init :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          rx_flow_up[source]
      ) |-> flush_valid && (flush_src == source) && sent_valid && (sent_src == source))
      else $error("flow %0d came UP without an INIT flush", source);

      a_ack_after_flush :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!credit_msg_valid || credit_msg_ready) ##1
          (credit_msg_valid && credit_msg_ack && credit_msg_dest == source) |->
          !restart_before[source])
      else $error("ACK to %0d before its restart flush took effect", source);
    end
  endgenerate

  a_reset :
  assert property (@(posedge clk) !rst_n |=> (rx_flow_up == '0) && !credit_msg_valid &&
      !flush_valid && !sent_valid)
  else $error("credit scheduler output active after a reset cycle");

endmodule

bind ick_fab_credit_sched ick_fab_credit_sched_checker #(
    .NUM_NODES(NUM_NODES),
    .NUM_LINKS(NUM_LINKS),
    .WINDOW   (WINDOW),
    .DATA_W   (DATA_W)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .node_active         (node_active),
    .cfg_rate            (cfg_rate),
    .cfg_bucket_depth    (cfg_bucket_depth),
    .free_valid          (free_valid),
    .free_src            (free_src),
    .skip_valid          (skip_valid),
    .skip_src            (skip_src),
    .restart_done        (restart_done),
    .restart_src_reg     (restart_src_reg),
    .flushed_expected_reg(flushed_expected_reg),
    .restart_reg         (restart_reg),
    .rx_flow_up          (rx_flow_up),
    .flush_valid         (flush_valid),
    .flush_src           (flush_src),
    .sent_valid          (sent_valid),
    .sent_src            (sent_src),
    .credit_msg_valid    (credit_msg_valid),
    .credit_msg_ready    (credit_msg_ready),
    .credit_msg_dest     (credit_msg_dest),
    .credit_msg_limit    (credit_msg_limit),
    .credit_msg_base     (credit_msg_base),
    .credit_msg_ack      (credit_msg_ack),
    .credit_msg_resync   (credit_msg_resync),
    .pick_valid          (pick_valid),
    .pick_src            (pick_src),
    .stage_valid_reg     (stage_valid_reg),
    .stage_src_reg       (stage_src_reg),
    .grant_cells         (grant_cells),
    .quantum_used        (quantum_used),
    .eligible_reg        (eligible_reg),
    .positive            (positive),
    .granted_reg         (granted_reg),
    .room_reg            (room_reg)
);

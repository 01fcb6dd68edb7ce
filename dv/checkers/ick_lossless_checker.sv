// =============================================================================
// ick_lossless_checker.sv : lossless accounting and pause assertions
// =============================================================================
`include "ick_defs.vh"

module ick_lossless_checker #(
    `include "ick_params.vh"
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [         NUM_PRIOS-1:0] cfg_lossless,
    input wire [        `ICK_LANES-1:0] ll_req_valid,
    input wire [        `ICK_LANES-1:0] ll_commit_valid,
    input wire [        NUM_GROUPS-1:0] m_pause,
    input wire [NUM_GROUPS*COUNT_W-1:0] obs_group_shared,
    input wire [NUM_GROUPS*COUNT_W-1:0] obs_group_headroom,
    input wire [           COUNT_W-1:0] obs_headroom_used
);

  localparam L = `ICK_LANES;

  // Headroom pool equals the sum of the group headroom counters
  function automatic [COUNT_W+7:0] headroom_sum(input [NUM_GROUPS*COUNT_W-1:0] counts);
    headroom_sum = '0;
    for (int g = 0; g < NUM_GROUPS; g++) headroom_sum += {8'd0, counts[g*COUNT_W+:COUNT_W]};
  endfunction

  ap_pause_in_reset :
  assert property (@(posedge clk) !rst_n |=> m_pause == {NUM_GROUPS{1'b0}});
  ap_headroom_sum :
  assert property (@(posedge clk) disable iff (!rst_n) headroom_sum(
      obs_group_headroom
  ) == {8'd0, obs_headroom_used});

  genvar lane;
  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
      ap_commit_request :
      assert property (@(posedge clk) disable iff (!rst_n)
          ll_commit_valid[lane] |-> ll_req_valid[lane]);
    end
  endgenerate

  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      ap_pause_lossless :
      assert property (@(posedge clk) disable iff (!rst_n) m_pause[group] |-> $past(
          cfg_lossless[group%NUM_CLASSES]
      ));
      ap_group_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          obs_group_shared[group*COUNT_W+:COUNT_W] <= NUM_CELLS &&
          obs_group_headroom[group*COUNT_W+:COUNT_W] <= NUM_CELLS);
    end
  endgenerate

endmodule

bind ick_lossless ick_lossless_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_lossless_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_lossless      (cfg_lossless),
    .ll_req_valid      (ll_req_valid),
    .ll_commit_valid   (ll_commit_valid),
    .m_pause           (m_pause),
    .obs_group_shared  (obs_group_shared),
    .obs_group_headroom(obs_group_headroom),
    .obs_headroom_used (obs_headroom_used)
);

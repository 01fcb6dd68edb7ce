// =============================================================================
// ick_admission_checker.sv : admission pipeline assertions
// =============================================================================
`include "ick_defs.vh"

module ick_admission_checker #(
    `include "ick_params.vh"
) (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire                                    init_done,
    input wire [                  `ICK_LANES-1:0] s_enq_valid,
    input wire [                  `ICK_LANES-1:0] s_enq_ready,
    input wire [            `ICK_LANES*TAG_W-1:0] s_enq_tag,
    input wire [            `ICK_LANES*LEN_W-1:0] s_enq_length,
    input wire [        `ICK_LANES*NUM_PORTS-1:0] s_enq_dest,
    input wire [                  `ICK_LANES-1:0] m_dec_valid,
    input wire [        `ICK_LANES*NUM_PORTS-1:0] m_dec_admit,
    input wire [`ICK_LANES*NUM_PORTS*CAUSE_W-1:0] m_dec_cause,
    input wire [                  `ICK_LANES-1:0] rec_valid,
    input wire [        `ICK_LANES*NUM_PORTS-1:0] rec_dest,
    input wire [           `ICK_LANES*COPY_W-1:0] rec_copies,
    input wire [                  `ICK_LANES-1:0] rec_credit,
    input wire [                  `ICK_LANES-1:0] drop_valid,
    input wire [                  `ICK_LANES-1:0] drop_invalid,
    input wire [                  `ICK_LANES-1:0] rel_valid,
    input wire [          `ICK_LANES*QUEUE_W-1:0] rel_queue,
    input wire [                  `ICK_LANES-1:0] ll_commit_valid,
    input wire [                  `ICK_LANES-1:0] ll_req_valid,
    input wire [                     COUNT_W-1:0] obs_buffer_used,
    input wire [                     COUNT_W-1:0] obs_shared_used,
    input wire [                    DCOUNT_W-1:0] obs_desc_used,
    input wire [                    DCOUNT_W-1:0] pool_desc_free,
    input wire [                `ICK_LANES*5-1:0] slots_used_reg
);

  localparam L = `ICK_LANES;
  localparam USABLE_DESCS = 2 * DESC_PER_POOL - 4 * NUM_QUEUES;
  localparam RECORD_SLOTS = 16;

  // ---------------------------------------------------------------------------
  // Reset and initialization
  // ---------------------------------------------------------------------------
  ap_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> s_enq_ready == {L{1'b0}});
  ap_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |=> s_enq_ready == {L{1'b0}});
  ap_dec_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> m_dec_valid == {L{1'b0}});

  // ---------------------------------------------------------------------------
  // Counter invariants
  // ---------------------------------------------------------------------------
  ap_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) obs_buffer_used <= NUM_CELLS);
  ap_shared_bound :
  assert property (@(posedge clk) disable iff (!rst_n) obs_shared_used <= obs_buffer_used);
  ap_desc_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      obs_desc_used + pool_desc_free == USABLE_DESCS[DCOUNT_W-1:0]);
  ap_desc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) obs_desc_used <= USABLE_DESCS[DCOUNT_W-1:0]);

  genvar lane;
  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
      wire accept = s_enq_valid[lane] & s_enq_ready[lane];

      // Enqueue handshake
      ap_enq_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_enq_valid[lane] && !s_enq_ready[lane] |=>
          s_enq_valid[lane] && $stable(
          s_enq_tag[lane*TAG_W+:TAG_W]
      ) && $stable(
          s_enq_length[lane*LEN_W+:LEN_W]
      ) && $stable(
          s_enq_dest[lane*NUM_PORTS+:NUM_PORTS]
      ));

      // Five-cycle decision, against a history of the handshakes
      logic [`ICK_DECISION_LATENCY:1] accept_history;
      always_ff @(posedge clk) begin
        if (!rst_n) accept_history <= '0;
        else accept_history <= {accept_history[`ICK_DECISION_LATENCY-1:1], accept};
      end

      ap_decision_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid[lane] == accept_history[`ICK_DECISION_LATENCY]);

      // Decision encoding
      for (genvar port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
        ap_admit_cause :
        assert property (@(posedge clk) disable iff (!rst_n)
            m_dec_valid[lane] && m_dec_admit[lane*NUM_PORTS+port] |->
            m_dec_cause[(lane*NUM_PORTS+port)*CAUSE_W+:CAUSE_W] == `ICK_CAUSE_ADMIT);
      end

      // Records and drops
      ap_record_decided :
      assert property (@(posedge clk) disable iff (!rst_n) rec_valid[lane] |-> drop_valid[lane]);
      ap_record_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          rec_valid[lane] |-> !drop_invalid[lane] && rec_dest[lane*NUM_PORTS+:NUM_PORTS] != 0);
      ap_record_copies :
      assert property (@(posedge clk) disable iff (!rst_n)
          rec_valid[lane] |->
          rec_copies[lane*COPY_W+:COPY_W] == $countones(
          rec_dest[lane*NUM_PORTS+:NUM_PORTS]
      ));
      ap_record_decision :
      assert property (@(posedge clk) disable iff (!rst_n)
          rec_valid[lane] |=> m_dec_valid[lane] && m_dec_admit[lane*NUM_PORTS+:NUM_PORTS] != 0);
      ap_commit_request :
      assert property (@(posedge clk) disable iff (!rst_n)
          ll_commit_valid[lane] |-> ll_req_valid[lane]);

      // Record buffer credit
      ap_slots_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          slots_used_reg[lane*5+:5] <= RECORD_SLOTS);
      ap_credit_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
          rec_credit[lane] |-> slots_used_reg[lane*5+:5] != 0);
      ap_slots_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_enq_ready[lane] |-> slots_used_reg[lane*5+:5] < RECORD_SLOTS);
    end
  endgenerate

  // Release lanes never share a queue
  ap_release_queues :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid[0] && rel_valid[1] |-> rel_queue[0+:QUEUE_W] != rel_queue[QUEUE_W+:QUEUE_W]);

endmodule

bind ick_admission ick_admission_checker #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_CLASSES  (NUM_CLASSES),
    .NUM_CELLS    (NUM_CELLS),
    .MAX_PKT_CELLS(MAX_PKT_CELLS),
    .DESC_PER_POOL(DESC_PER_POOL)
) u_admission_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done      (init_done),
    .s_enq_valid    (s_enq_valid),
    .s_enq_ready    (s_enq_ready),
    .s_enq_tag      (s_enq_tag),
    .s_enq_length   (s_enq_length),
    .s_enq_dest     (s_enq_dest),
    .m_dec_valid    (m_dec_valid),
    .m_dec_admit    (m_dec_admit),
    .m_dec_cause    (m_dec_cause),
    .rec_valid      (rec_valid),
    .rec_dest       (rec_dest),
    .rec_copies     (rec_copies),
    .rec_credit     (rec_credit),
    .drop_valid     (drop_valid),
    .drop_invalid   (drop_invalid),
    .rel_valid      (rel_valid),
    .rel_queue      (rel_queue),
    .ll_commit_valid(ll_commit_valid),
    .ll_req_valid   (ll_req_valid),
    .obs_buffer_used(obs_buffer_used),
    .obs_shared_used(obs_shared_used),
    .obs_desc_used  (obs_desc_used),
    .pool_desc_free (pool_desc_free),
    .slots_used_reg (slots_used_reg)
);

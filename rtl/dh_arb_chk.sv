// -----------------------------------------------------------------------------
// dh_arb_chk.sv : arbiter handshake, schedule and credit assertions
// -----------------------------------------------------------------------------
module dh_arb_chk
  import dh_pkg::*;
  import dh_arb_pkg::*;
#(
    parameter int unsigned NumPorts      = DefaultPorts,
    parameter int unsigned NumPartitions = DefaultPartitions
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     port_arb_req_valid [NumPorts],
    input port_req_t                port_arb_req       [NumPorts],
    input logic                     arb_port_req_ready [NumPorts],
    input logic                     req_valid          [NumPorts],
    input port_req_t                req                [NumPorts],
    input logic      [NumPorts-1:0] port_accept,
    input logic      [NumPorts-1:0] port_permit,
    input pipe_op_t                 snp_arb_op         [NumBanks],
    input logic                     arb_snp_ready      [NumBanks],
    input logic                     flush_valid,
    input logic                     flush_take,
    input logic                     flush_ready_bank   [NumBanks],
    input logic                     mshr_arb_fill_req  [NumBanks],
    input logic                     mshr_arb_fill_group[NumBanks],
    input logic                     arb_mshr_fill_grant[NumBanks],
    input pipe_op_t                 arb_tag_op_i       [NumBanks],
    input logic      [NumPorts-1:0] port_accept_bank   [NumBanks],
    input deficit_t                 deficit            [NumPorts],
    input credit_deficit_t          credit_deficit     [NumPorts],
    input logic      [NumPorts-1:0] credit_take,
    input logic      [NumPorts-1:0] credit_refund,
    input outcome_t                 tag_outcome_t3     [NumBanks],
    input credit_return_t           mshr_arb_credit    [NumBanks+1],
    input logic      [         9:0] credit_held        [NumPartitions],
    input logic      [         9:0] credit_limit       [NumPartitions],
    input logic      [         9:0] credit_reserve     [NumPartitions],
    input logic      [         9:0] credit_pool
);

  // ===========================================================================
  // Snoop parks
  // ===========================================================================
  // Parks of the last cycle, from the T3 outcomes
  logic     [NumBanks-1:0] park_q;
  trk_idx_t                park_trk_q[NumBanks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        park_q[b] <= snoop_parks_on(tag_outcome_t3[b], tag_outcome_t3[b].trk);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      park_trk_q[b] <= tag_outcome_t3[b].trk;
    end
  end

  // ===========================================================================
  // Request stage
  // ===========================================================================
  // Each accepted request leaves the stage exactly once, by a pick that holds
  // a credit permit when it needs one, so no credit is taken twice. The stage
  // count below follows accepts and picks independently of the stage flops.
  // The third entry takes only an operation that needs no credit.
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic       accept;
    logic       take;
    logic       head_valid;
    logic       head_credit;
    logic       permit;
    logic       incoming_credit;
    logic [1:0] held_q;

    assign accept          = port_arb_req_valid[p] && arb_port_req_ready[p];
    assign take            = port_accept[p];
    assign head_valid      = req_valid[p];
    assign head_credit     = req_valid[p] && needs_credit(req[p].kind, req[p].replay);
    assign permit          = port_permit[p];
    assign incoming_credit = needs_credit(port_arb_req[p].kind, port_arb_req[p].replay);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= '0;
      end else begin
        held_q <= held_q + 2'(accept) - 2'(take);
      end
    end

    a_take_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n) take |-> head_valid);

    a_take_needs_permit :
    assert property (@(posedge clk) disable iff (!rst_n) take && head_credit |-> permit);

    a_stage_count :
    assert property (@(posedge clk) disable iff (!rst_n) (held_q != 2'd0) == head_valid);

    a_accept_has_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (held_q < 2'd2) || take || (held_q == 2'd2 && !incoming_credit));

    a_credit_behind_permit :
    assert property (@(posedge clk) disable iff (!rst_n)
      accept && head_credit && incoming_credit |-> permit);

    // The counter saturates at the floor and is never reloaded past a weight
    deficit_t port_deficit;

    assign port_deficit = deficit[p];

    a_deficit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_deficit >= DeficitFloor && port_deficit <= deficit_t'(255));

    // A refund lands on a take RefundDelay cycles back, and the refunds of
    // takes still in flight can lift a reloaded counter past twice the weight
    credit_deficit_t        port_credit_deficit;
    logic                   refund;
    logic [RefundDelay-1:0] take_line_q;

    assign port_credit_deficit = credit_deficit[p];
    assign refund              = credit_refund[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        take_line_q <= '0;
      end else begin
        take_line_q <= {take_line_q[RefundDelay-2:0], credit_take[p]};
      end
    end

    a_refund_after_take :
    assert property (@(posedge clk) disable iff (!rst_n) refund |-> take_line_q[RefundDelay-1])
    else $error("dh_arb: port %0d credit refund without a take %0d cycles before", p, RefundDelay);

    a_credit_deficit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_credit_deficit >= CreditDeficitFloor && port_credit_deficit <= CreditDeficitCeiling)
    else $error("dh_arb: port %0d credit deficit %0d out of range", p, port_credit_deficit);

    // A replay at the head is urgent from the cycle after a snoop parks on
    // its tracker
    logic head_parked;
    logic head_urgent;

    assign head_parked = req_valid[p] && req[p].replay && park_q[req[p].addr[BankWidth-1:0]] &&
                         (park_trk_q[req[p].addr[BankWidth-1:0]] == req[p].trk);
    assign head_urgent = req[p].urgent;

    a_parked_replay_urgent :
    assert property (@(posedge clk) disable iff (!rst_n) head_parked |-> head_urgent)
    else
      $error("dh_arb: port %0d replay of tracker %0d not urgent after a snoop park", p, req[p].trk);
  end

  a_flush_take_needs_op :
  assert property (@(posedge clk) disable iff (!rst_n) flush_take |-> flush_valid);

  // ===========================================================================
  // One pick per bank, fill port kept free
  // ===========================================================================
  // Array elements are copied to local nets first, because sampled values of
  // unpacked array elements are not reliable in the simulator
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic                    snoop_valid;
    logic                    snoop_ready;
    logic                    fill_req;
    logic                    fill_grant;
    logic                    fill_group;
    logic                    flush_here;
    logic [    NumPorts-1:0] accept;
    logic                    op_valid;
    logic [NumWayGroups-1:0] op_groups;
    logic                    picked;

    assign snoop_valid = snp_arb_op[b].valid;
    assign snoop_ready = arb_snp_ready[b];
    assign fill_req = mshr_arb_fill_req[b];
    assign fill_grant = arb_mshr_fill_grant[b];
    assign fill_group = mshr_arb_fill_group[b];
    assign flush_here = flush_ready_bank[b];
    assign accept = port_accept_bank[b];
    assign op_valid = arb_tag_op_i[b].valid;
    assign op_groups = arb_tag_op_i[b].groups;
    assign picked = snoop_ready || (|accept) || flush_here;

    a_snoop_ready_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n) snoop_ready |-> snoop_valid);

    a_grant_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n) fill_grant |-> fill_req);

    a_one_port_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accept));

    a_one_pick_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {snoop_ready, |accept, flush_here}
    ));

    // Checks one cycle after the pick use these flops instead of |=>, which
    // misfired in this simulator on nets derived from unpacked arrays
    logic                    picked_q;
    logic                    fill_grant_q;
    logic [NumWayGroups-1:0] fill_groups_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        picked_q      <= 1'b0;
        fill_grant_q  <= 1'b0;
        fill_groups_q <= '0;
      end else begin
        picked_q      <= picked;
        fill_grant_q  <= fill_grant;
        fill_groups_q <= fill_group ? 2'b10 : 2'b01;
      end
    end

    a_pick_registered :
    assert property (@(posedge clk) disable iff (!rst_n) picked_q |-> op_valid);

    a_fill_group_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_grant_q |-> !(op_valid && (|(op_groups & fill_groups_q))));
  end

  // ===========================================================================
  // Partition credits
  // ===========================================================================
  // Credits are counted here from the I-stage takes and the returns, apart
  // from the counters of dh_arb_credit, and held to the partition's reserve
  // plus pool cap.
  logic [11:0] held_q[NumPartitions];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NumPartitions; n++) begin
        held_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NumPartitions; n++) begin
        logic [11:0] count;
        count = held_q[n];
        for (int b = 0; b < NumBanks; b++) begin
          if (arb_tag_op_i[b].valid && arb_tag_op_i[b].credit &&
              int'(arb_tag_op_i[b].part) == n) begin
            count = count + 12'd1;
          end
          if (tag_outcome_t3[b].valid && tag_outcome_t3[b].credit_return &&
              int'(tag_outcome_t3[b].part) == n) begin
            count = count - 12'd1;
          end
        end
        for (int r = 0; r <= NumBanks; r++) begin
          if (mshr_arb_credit[r].valid && int'(mshr_arb_credit[r].part) == n) begin
            count = count - 12'd1;
          end
        end
        held_q[n] <= count;
      end
    end
  end

  for (genvar n = 0; n < NumPartitions; n++) begin : g_part
    logic [11:0] held;
    logic [ 9:0] design_held;
    logic [ 9:0] limit;

    assign held        = held_q[n];
    assign design_held = credit_held[n];
    assign limit       = credit_limit[n];

    a_held_count :
    assert property (@(posedge clk) disable iff (!rst_n) held == 12'(design_held))
    else $error("dh_arb: partition %0d credit count %0d, expected %0d", n, design_held, held);

    a_part_limit :
    assert property (@(posedge clk) disable iff (!rst_n) held <= 12'(limit))
    else $error("dh_arb: partition %0d holds %0d credits past its limit %0d", n, held, limit);
  end

  // The credits held beyond the reserves, summed over every partition, stay
  // within the shared pool
  logic [11:0] pool_used;

  always_comb begin
    pool_used = '0;
    for (int n = 0; n < NumPartitions; n++) begin
      if (held_q[n] > 12'(credit_reserve[n])) begin
        pool_used = pool_used + held_q[n] - 12'(credit_reserve[n]);
      end
    end
  end

  a_pool_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pool_used <= 12'(credit_pool))
  else $error("dh_arb: partitions hold %0d pool credits, pool is %0d", pool_used, credit_pool);

endmodule

bind dh_arb dh_arb_chk #(
    .NumPorts     (NumPorts),
    .NumPartitions(NumPartitions)
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .port_arb_req_valid (port_arb_req_valid),
    .port_arb_req       (port_arb_req),
    .arb_port_req_ready (arb_port_req_ready),
    .req_valid          (req_valid),
    .req                (req),
    .port_accept        (port_accept),
    .port_permit        (port_permit),
    .snp_arb_op         (snp_arb_op),
    .arb_snp_ready      (arb_snp_ready),
    .flush_valid        (flush_valid),
    .flush_take         (flush_take),
    .flush_ready_bank   (flush_ready_bank),
    .mshr_arb_fill_req  (mshr_arb_fill_req),
    .mshr_arb_fill_group(mshr_arb_fill_group),
    .arb_mshr_fill_grant(arb_mshr_fill_grant),
    .arb_tag_op_i       (arb_tag_op_i),
    .port_accept_bank   (port_accept_bank),
    .deficit            (u_wrr.deficit_q),
    .credit_deficit     (u_credit.credit_deficit_q),
    .credit_take        (port_take),
    .credit_refund      (u_credit.port_refund_q),
    .tag_outcome_t3     (tag_outcome_t3),
    .mshr_arb_credit    (mshr_arb_credit),
    .credit_held        (u_credit.held_q),
    .credit_limit       (u_credit.limit_q),
    .credit_reserve     (u_credit.reserve_q),
    .credit_pool        (u_credit.pool_size_q)
);

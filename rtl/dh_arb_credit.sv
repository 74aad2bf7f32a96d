// -----------------------------------------------------------------------------
// dh_arb_credit.sv : partition tracker credit counters and take permits
// -----------------------------------------------------------------------------
module dh_arb_credit
  import dh_pkg::*;
  import dh_arb_pkg::*;
#(
    parameter int unsigned NumPorts      = DefaultPorts,
    parameter int unsigned NumPartitions = DefaultPartitions,
    parameter int unsigned NumTrackers   = DefaultTrackers
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic           [NumPorts-1:0] port_wait,
    // a credit request held or presented in this cycle
    input  logic           [NumPorts-1:0] port_need,
    input  part_idx_t                     port_part          [     NumPorts],
    input  logic           [         7:0] csr_arb_port_weight[     NumPorts],
    input  logic           [NumPorts-1:0] port_take,
    output logic           [NumPorts-1:0] port_permit,
    input  pipe_op_t                      arb_tag_op_i       [     NumBanks],
    input  outcome_t                      tag_outcome_t3     [     NumBanks],
    input  credit_return_t                mshr_arb_credit    [   NumBanks+1],
    input  part_cfg_t                     csr_arb_part_cfg   [NumPartitions],
    output logic                          arb_csr_trk_full   [NumPartitions]
);

  localparam int unsigned NumReturns = 2 * NumBanks + 1;
  localparam int unsigned CountWidth = 10;
  localparam int unsigned PartWidth = (NumPartitions > 1) ? $clog2(NumPartitions) : 1;

  typedef logic signed [CountWidth:0] room_t;

  // ===========================================================================
  // Configuration sums
  // ===========================================================================
  // The reserve sum and per-partition limit change only on CSR writes, so they
  // are registered to keep the adder tree out of the permit path.
  logic [CountWidth-1:0] pool_size_q;
  logic [CountWidth-1:0] limit_q     [NumPartitions];
  logic [CountWidth-1:0] reserve_q   [NumPartitions];
  logic [CountWidth-1:0] reserve_sum;

  always_comb begin
    reserve_sum = '0;
    for (int n = 0; n < NumPartitions; n++) begin
      reserve_sum = reserve_sum + CountWidth'(csr_arb_part_cfg[n].trk_reserve);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_size_q <= '0;
      for (int n = 0; n < NumPartitions; n++) begin
        limit_q[n]   <= '0;
        reserve_q[n] <= '0;
      end
    end else begin
      pool_size_q <= (reserve_sum >= CountWidth'(NumTrackers)) ? '0 :
                     CountWidth'(NumTrackers) - reserve_sum;
      for (int n = 0; n < NumPartitions; n++) begin
        limit_q[n]   <= CountWidth'(csr_arb_part_cfg[n].trk_reserve) +
                        CountWidth'(csr_arb_part_cfg[n].trk_pool_cap);
        reserve_q[n] <= CountWidth'(csr_arb_part_cfg[n].trk_reserve);
      end
    end
  end

  // ===========================================================================
  // Takes and returns
  // ===========================================================================
  // Takes are counted from the registered I-stage ops and returns straight
  // from the registered outputs of dh_tag and dh_mshr, so every counter update
  // starts from flops and a returned credit is usable in the next cycle.
  logic            return_valid[   NumReturns];
  part_idx_t       return_part [   NumReturns];
  logic      [2:0] take_count  [NumPartitions];
  logic      [3:0] return_count[NumPartitions];
  logic      [2:0] take_total;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      return_valid[b] = tag_outcome_t3[b].valid && tag_outcome_t3[b].credit_return;
      return_part[b]  = tag_outcome_t3[b].part;
    end
    for (int r = 0; r <= NumBanks; r++) begin
      return_valid[NumBanks+r] = mshr_arb_credit[r].valid;
      return_part[NumBanks+r]  = mshr_arb_credit[r].part;
    end
  end

  always_comb begin
    take_total = '0;
    for (int n = 0; n < NumPartitions; n++) begin
      take_count[n]   = '0;
      return_count[n] = '0;
      for (int b = 0; b < NumBanks; b++) begin
        if (arb_tag_op_i[b].valid && arb_tag_op_i[b].credit &&
            PartWidth'(arb_tag_op_i[b].part) == PartWidth'(n)) begin
          take_count[n] = take_count[n] + 3'd1;
        end
      end
      for (int r = 0; r < NumReturns; r++) begin
        if (return_valid[r] && PartWidth'(return_part[r]) == PartWidth'(n)) begin
          return_count[n] = return_count[n] + 4'd1;
        end
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      take_total = take_total + 3'(arb_tag_op_i[b].valid && arb_tag_op_i[b].credit);
    end
  end

  // ===========================================================================
  // Held counts and pool use
  // ===========================================================================
  // The pool use is registered as two half sums over the partitions, with the
  // takes of the cycle added to the first, so the sum over every partition
  // never sits in one cycle with the free-credit sums that read it.
  localparam int unsigned HalfPartitions = (NumPartitions + 1) / 2;

  logic [CountWidth-1:0] held_q     [NumPartitions];
  logic [CountWidth-1:0] pool_excess[NumPartitions];
  logic [CountWidth-1:0] pool_half  [            2];
  logic [CountWidth-1:0] pool_half_q[            2];

  always_comb begin
    pool_half[0] = CountWidth'(take_total);
    pool_half[1] = '0;
    for (int n = 0; n < NumPartitions; n++) begin
      pool_excess[n] = (held_q[n] > reserve_q[n]) ? held_q[n] - reserve_q[n] : '0;
      if (n < HalfPartitions) begin
        pool_half[0] = pool_half[0] + pool_excess[n];
      end else begin
        pool_half[1] = pool_half[1] + pool_excess[n];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_half_q[0] <= '0;
      pool_half_q[1] <= '0;
      for (int n = 0; n < NumPartitions; n++) begin
        held_q[n] <= '0;
      end
    end else begin
      pool_half_q[0] <= pool_half[0];
      pool_half_q[1] <= pool_half[1];
      for (int n = 0; n < NumPartitions; n++) begin
        held_q[n] <= held_q[n] + CountWidth'(take_count[n]) - CountWidth'(return_count[n]);
      end
    end
  end

  // ===========================================================================
  // Free credits
  // ===========================================================================
  // held_q lags takes by one cycle and the pool half sums by two, so the rooms
  // below subtract the takes not yet counted. Returns lag too, which only
  // delays a credit. At most one take per bank is made in a cycle, so a pool
  // room of NumBanks covers every partition at once.
  localparam int unsigned WaitWidth = $clog2(NumPorts + 1);

  room_t                     part_room    [NumPartitions];
  room_t                     reserve_room [NumPartitions];
  room_t                     pool_room;
  logic  [    WaitWidth-1:0] wait_count   [NumPartitions];
  logic  [NumPartitions-1:0] part_waiting;
  logic  [NumPartitions-1:0] credit_free;

  always_comb begin
    pool_room = room_t'(pool_size_q) - room_t'(pool_half_q[0]) - room_t'(pool_half_q[1]) -
                room_t'(take_total);
    for (int n = 0; n < NumPartitions; n++) begin
      wait_count[n] = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (port_need[p] && PartWidth'(port_part[p]) == PartWidth'(n)) begin
          wait_count[n] = wait_count[n] + WaitWidth'(1);
        end
      end
      part_waiting[n] = (wait_count[n] != '0);
      part_room[n]    = room_t'(limit_q[n]) - room_t'(held_q[n]) - room_t'(take_count[n]);
      reserve_room[n] = room_t'(reserve_q[n]) - room_t'(held_q[n]) - room_t'(take_count[n]);
      credit_free[n]  = (part_room[n] >= 1) && ((reserve_room[n] >= 1) || (pool_room >= 1));
    end
  end

  // ===========================================================================
  // Free credits in the next cycle
  // ===========================================================================
  // Permits are registered, so they are judged a cycle ahead. Every waiting
  // port that holds a permit now may take a credit in this cycle, so its take
  // is subtracted before it is counted. A waiting port keeps its permit until
  // it is picked, so its credit stays set aside until then. A partition grants
  // every port at once only if it could serve all its ports, up to one per
  // bank. The ports beyond one per bank are not counted, so their kept permits
  // are dropped in any cycle that finds the partition or the pool short of the
  // permits outstanding, and they wait for a new grant. Each room is one flat
  // sum with the term it is compared with, so the subtractions form one adder
  // tree rather than a chain.
  logic  [     NumPorts-1:0] port_permit_q;
  logic  [    WaitWidth-1:0] flight_count  [NumPartitions];
  logic  [    WaitWidth-1:0] flight_total;
  logic  [    WaitWidth-1:0] member_count  [NumPartitions];
  room_t                     serve_count   [NumPartitions];
  room_t                     part_ahead    [NumPartitions];
  room_t                     reserve_ahead [NumPartitions];
  room_t                     part_margin   [NumPartitions];
  room_t                     reserve_margin[NumPartitions];
  room_t                     pool_ahead;
  logic  [NumPartitions-1:0] ample;
  logic  [NumPartitions-1:0] single_ok;
  logic  [NumPartitions-1:0] pool_only;
  logic  [NumPartitions-1:0] keep_ok;

  always_comb begin
    flight_total = '0;
    for (int p = 0; p < NumPorts; p++) begin
      flight_total = flight_total + WaitWidth'(port_wait[p] && port_permit_q[p]);
    end
    pool_ahead = room_t'(pool_size_q) - room_t'(pool_half_q[0]) - room_t'(pool_half_q[1]) -
                 room_t'(take_total) - room_t'(flight_total);
    for (int n = 0; n < NumPartitions; n++) begin
      flight_count[n] = '0;
      member_count[n] = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (PartWidth'(port_part[p]) == PartWidth'(n)) begin
          member_count[n] = member_count[n] + WaitWidth'(1);
          if (port_wait[p] && port_permit_q[p]) begin
            flight_count[n] = flight_count[n] + WaitWidth'(1);
          end
        end
      end
      serve_count[n]    = (member_count[n] > WaitWidth'(NumBanks)) ? room_t'(NumBanks) :
                                                                     room_t'(member_count[n]);
      part_ahead[n]     = room_t'(limit_q[n]) - room_t'(held_q[n]) - room_t'(take_count[n]) -
                          room_t'(flight_count[n]);
      reserve_ahead[n]  = room_t'(reserve_q[n]) - room_t'(held_q[n]) - room_t'(take_count[n]) -
                          room_t'(flight_count[n]);
      part_margin[n]    = room_t'(limit_q[n]) - room_t'(held_q[n]) - room_t'(take_count[n]) -
                          room_t'(flight_count[n]) - serve_count[n];
      reserve_margin[n] = room_t'(reserve_q[n]) - room_t'(held_q[n]) - room_t'(take_count[n]) -
                          room_t'(flight_count[n]) - serve_count[n];
      ample[n]          = (part_margin[n] >= 0) &&
                          ((reserve_margin[n] >= 0) || (pool_ahead >= room_t'(NumBanks)));
      single_ok[n]      = (part_ahead[n] >= 1) &&
                          ((reserve_ahead[n] >= 1) || (pool_ahead >= room_t'(NumBanks)));
      pool_only[n]      = (part_ahead[n] >= 1) && (reserve_ahead[n] < 1) && (pool_ahead >= 1) &&
                          (pool_ahead < room_t'(NumBanks));
      keep_ok[n]        = (part_ahead[n] >= 0) && ((reserve_ahead[n] >= 0) || (pool_ahead >= 0));
    end
  end

  // ===========================================================================
  // Credit order
  // ===========================================================================
  // Once a partition has fewer free credits than waiting ports, only its
  // first waiting port with credit deficit may take one, so takes follow the
  // weights. The counters of a partition reload when none of its waiting
  // ports has credit deficit left.
  credit_deficit_t                     credit_deficit_q [NumPorts];
  credit_deficit_t                     credit_deficit_d [NumPorts];
  credit_deficit_t                     credit_weight    [NumPorts];
  credit_deficit_t                     credit_base      [NumPorts];
  logic            [     NumPorts-1:0] port_credit_left;
  logic            [NumPartitions-1:0] part_reload;
  logic            [     NumPorts-1:0] port_candidate;
  logic            [     NumPorts-1:0] port_first;
  logic            [NumPartitions-1:0] part_claimed;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_credit_left[p] = (credit_deficit_q[p] > credit_deficit_t'(0));
    end
    for (int n = 0; n < NumPartitions; n++) begin
      part_reload[n] = 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        if (port_wait[p] && port_credit_left[p] && PartWidth'(port_part[p]) == PartWidth'(n)) begin
          part_reload[n] = 1'b0;
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_candidate[p] = port_wait[p] &&
                          (port_credit_left[p] || part_reload[PartWidth'(port_part[p])]);
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_first[p] = port_candidate[p];
      for (int q = 0; q < p; q++) begin
        if (port_candidate[q] && PartWidth'(port_part[q]) == PartWidth'(port_part[p])) begin
          port_first[p] = 1'b0;
        end
      end
    end
    for (int n = 0; n < NumPartitions; n++) begin
      part_claimed[n] = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (port_candidate[p] && PartWidth'(port_part[p]) == PartWidth'(n)) begin
          part_claimed[n] = 1'b1;
        end
      end
    end
  end

  // A credit that comes back in the T3 outcome of a port's op that parks or
  // is retried bought nothing, and the op takes a credit again when it is
  // presented again, so that take is undone. Hits and merges stay charged.
  // The outcome is registered first, so the deficit update stays off the
  // outcome input, and a port has at most one op at T3 in a cycle.
  logic [NumPorts-1:0] port_refund_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_refund_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        port_refund_q[p] <= 1'b0;
        for (int b = 0; b < NumBanks; b++) begin
          if (tag_outcome_t3[b].valid && tag_outcome_t3[b].credit_return &&
              (tag_outcome_t3[b].outcome inside {OutParkTrk, OutParkEvict, OutParkSet,
                                                 OutParkFlush, OutRetry}) &&
              (tag_outcome_t3[b].src == SrcPort) && (tag_outcome_t3[b].port == port_idx_t'(p))) begin
            port_refund_q[p] <= 1'b1;
          end
        end
      end
    end
  end

  // A refund undoes exactly the charge of its take. The bank pipeline never
  // stalls, so the refund of a take arrives RefundDelay cycles later, and a
  // delay line of the charges tells whether that take was charged or fell
  // on the floor. A refund is never clipped at the top, because a reload
  // between the take and the refund would otherwise keep the charge.
  logic [ RefundDelay-1:0] take_charged_q[NumPorts];
  logic [    NumPorts-1:0] port_charge;
  logic [    NumPorts-1:0] port_repay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        take_charged_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        take_charged_q[p] <= {take_charged_q[p][RefundDelay-2:0], port_charge[p]};
      end
    end
  end

  // Every other take is charged, so a port that takes while credits are
  // plentiful goes below zero and gets that much less after its partition's
  // next reload. Deficit left at a reload is kept up to one weight, because a
  // port with no credit request at that moment is not waiting and would
  // otherwise lose the rest of its share.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      credit_weight[p] = credit_deficit_t'(deficit_weight(csr_arb_port_weight[p]));
      credit_base[p]   = credit_deficit_q[p];
      if (part_reload[PartWidth'(port_part[p])]) begin
        credit_base[p] = (credit_deficit_q[p] > credit_weight[p]) ?
                         credit_weight[p] + credit_weight[p] :
                         credit_deficit_q[p] + credit_weight[p];
      end
      port_charge[p]      = port_take[p] && (credit_base[p] > CreditDeficitFloor);
      port_repay[p]       = port_refund_q[p] && take_charged_q[p][RefundDelay-1];
      credit_deficit_d[p] = credit_base[p];
      if (port_charge[p] && !port_repay[p]) begin
        credit_deficit_d[p] = credit_base[p] - credit_deficit_t'(1);
      end
      if (port_repay[p] && !port_charge[p]) begin
        credit_deficit_d[p] = credit_base[p] + credit_deficit_t'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        credit_deficit_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (part_reload[PartWidth'(port_part[p])] || port_charge[p] || port_repay[p]) begin
          credit_deficit_q[p] <= credit_deficit_d[p];
        end
      end
    end
  end

  // ===========================================================================
  // Short partitions
  // ===========================================================================
  // Credits that come back together can leave a partition with enough for
  // every port for a cycle while it is short on average, and permits to every
  // port in such cycles would let a port beyond its share take a credit in
  // each of them without ever paying it back. A partition that counted a
  // tracker-full cycle within the last ShortCycles cycles therefore grants
  // those permits only to ports with credit deficit left, or to all at a
  // reload.
  localparam int unsigned ShortCycles = 16;
  localparam int unsigned ShortWidth = $clog2(ShortCycles);

  logic [NumPartitions-1:0] trk_full_q;
  logic [ ShortWidth-1:0]   short_count_q[NumPartitions];
  logic [NumPartitions-1:0] part_short;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NumPartitions; n++) begin
        short_count_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NumPartitions; n++) begin
        if (trk_full_q[n]) begin
          short_count_q[n] <= ShortWidth'(ShortCycles - 1);
        end else if (short_count_q[n] != '0) begin
          short_count_q[n] <= short_count_q[n] - ShortWidth'(1);
        end
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NumPartitions; n++) begin
      part_short[n] = trk_full_q[n] || (short_count_q[n] != '0);
    end
  end

  // ===========================================================================
  // Permits
  // ===========================================================================
  // A take that needs the last pool credits goes to one partition per cycle,
  // chosen by a rotating start, so two partitions never share one credit.
  logic [NumPartitions-1:0] token_want;
  logic [NumPartitions-1:0] token;
  logic [    PartWidth-1:0] token_start_q;
  logic [     NumPorts-1:0] port_ample;

  assign token_want = part_claimed & pool_only & ~single_ok;

  dh_arb_rotate #(
      .Width(NumPartitions)
  ) u_token_rotate (
      .request(token_want),
      .start  (token_start_q),
      .grant  (token)
  );

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_ample[p] = ample[PartWidth'(port_part[p])] &&
                      (port_credit_left[p] || part_reload[PartWidth'(port_part[p])] ||
                       !part_short[PartWidth'(port_part[p])]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_permit_q <= '0;
      token_start_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        port_permit_q[p] <= port_ample[p] ||
                            (port_first[p] && (single_ok[PartWidth'(port_part[p])] ||
                                               token[PartWidth'(port_part[p])])) ||
                            (port_permit_q[p] && port_wait[p] && !port_take[p] &&
                             keep_ok[PartWidth'(port_part[p])]);
      end
      if (token_start_q == PartWidth'(NumPartitions - 1)) begin
        token_start_q <= '0;
      end else begin
        token_start_q <= token_start_q + PartWidth'(1);
      end
    end
  end

  assign port_permit = port_permit_q;

  // ===========================================================================
  // Tracker-full cycles
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_full_q <= '0;
    end else begin
      trk_full_q <= part_waiting & ~credit_free;
    end
  end

  always_comb begin
    for (int n = 0; n < NumPartitions; n++) begin
      arb_csr_trk_full[n] = trk_full_q[n];
    end
  end

endmodule

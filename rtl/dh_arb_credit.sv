// -----------------------------------------------------------------------------
// dh_arb_credit.sv : partition tracker credit counters and take permits
// -----------------------------------------------------------------------------
module dh_arb_credit
  import dh_pkg::*;
#(
    parameter int unsigned NumPartitions = DefaultPartitions,
    parameter int unsigned NumTrackers   = DefaultTrackers
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic           [NumPartitions-1:0] demand_bank     [     NumBanks],
    output logic           [NumPartitions-1:0] permit_bank     [     NumBanks],
    input  pipe_op_t                           arb_tag_op_i    [     NumBanks],
    input  outcome_t                           tag_outcome_t3  [     NumBanks],
    input  credit_return_t                     mshr_arb_credit [   NumBanks+1],
    input  part_cfg_t                          csr_arb_part_cfg[NumPartitions],
    output logic                               arb_csr_trk_full[NumPartitions]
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
  logic            return_valid  [   NumReturns];
  part_idx_t       return_part   [   NumReturns];
  logic      [2:0] take_count    [NumPartitions];
  logic      [3:0] return_count  [NumPartitions];
  logic      [2:0] take_total;
  logic      [2:0] take_total_q;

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
  logic [CountWidth-1:0] held_q      [NumPartitions];
  logic [CountWidth-1:0] pool_used_q;
  logic [CountWidth-1:0] pool_used;

  always_comb begin
    pool_used = '0;
    for (int n = 0; n < NumPartitions; n++) begin
      if (held_q[n] > reserve_q[n]) begin
        pool_used = pool_used + (held_q[n] - reserve_q[n]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_used_q  <= '0;
      take_total_q <= '0;
      for (int n = 0; n < NumPartitions; n++) begin
        held_q[n] <= '0;
      end
    end else begin
      pool_used_q  <= pool_used;
      take_total_q <= take_total;
      for (int n = 0; n < NumPartitions; n++) begin
        held_q[n] <= held_q[n] + CountWidth'(take_count[n]) - CountWidth'(return_count[n]);
      end
    end
  end

  // ===========================================================================
  // Permits
  // ===========================================================================
  // held_q lags takes by one cycle and pool_used_q by two, so the rooms below
  // subtract the takes not yet counted. Returns lag too, which only delays a
  // credit. A partition with room for four takes may take in every bank; any
  // other partition takes at most one credit per cycle, in the one token bank.
  room_t                     part_room     [NumPartitions];
  room_t                     reserve_room  [NumPartitions];
  room_t                     pool_room;
  logic  [NumPartitions-1:0] ample;
  logic  [NumPartitions-1:0] scarce_ok;
  logic  [     NumBanks-1:0] scarce_demand;
  logic  [    BankWidth-1:0] token_start_q;
  logic  [    BankWidth-1:0] token_bank;
  logic                      token_valid;

  always_comb begin
    pool_room = room_t'(pool_size_q) - room_t'(pool_used_q) - room_t'(take_total_q) -
                room_t'(take_total);
    for (int n = 0; n < NumPartitions; n++) begin
      part_room[n]    = room_t'(limit_q[n]) - room_t'(held_q[n]) - room_t'(take_count[n]);
      reserve_room[n] = room_t'(reserve_q[n]) - room_t'(held_q[n]) - room_t'(take_count[n]);
      ample[n]        = (part_room[n] >= 4) && ((reserve_room[n] >= 4) || (pool_room >= 4));
      scarce_ok[n]    = (part_room[n] >= 1) && ((reserve_room[n] >= 1) || (pool_room >= 1));
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      scarce_demand[b] = |(demand_bank[b] & scarce_ok & ~ample);
    end
    token_valid = 1'b0;
    token_bank  = token_start_q;
    for (int k = NumBanks - 1; k >= 0; k--) begin
      if (scarce_demand[BankWidth'(token_start_q+BankWidth'(k))]) begin
        token_valid = 1'b1;
        token_bank  = BankWidth'(token_start_q + BankWidth'(k));
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      permit_bank[b] = ample;
      if (token_valid && token_bank == BankWidth'(b)) begin
        permit_bank[b] = ample | scarce_ok;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_start_q <= '0;
    end else begin
      token_start_q <= token_start_q + BankWidth'(1);
    end
  end

  // ===========================================================================
  // Tracker-full cycles
  // ===========================================================================
  logic [NumPartitions-1:0] trk_full_q;
  logic [NumPartitions-1:0] trk_full;

  always_comb begin
    trk_full = '0;
    for (int b = 0; b < NumBanks; b++) begin
      trk_full = trk_full | (demand_bank[b] & ~permit_bank[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_full_q <= '0;
    end else begin
      trk_full_q <= trk_full;
    end
  end

  always_comb begin
    for (int n = 0; n < NumPartitions; n++) begin
      arb_csr_trk_full[n] = trk_full_q[n];
    end
  end

endmodule

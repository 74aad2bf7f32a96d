// -----------------------------------------------------------------------------
// dh_arb_credit_formal.sv : partition credit limit proof wrapper
// -----------------------------------------------------------------------------
module dh_arb_credit_formal
  import dh_pkg::*;
  import dh_arb_pkg::*;
#(
    parameter int unsigned NumPorts      = 2,
    parameter int unsigned NumPartitions = 2,
    parameter int unsigned NumTrackers   = 8,
    parameter bit          CheckBooked   = 1,
    parameter bit          CheckPool     = 0
) (
    input logic                          clk,
    input logic           [NumPorts-1:0] port_wait,
    input logic           [NumPorts-1:0] port_need,
    input part_idx_t                     port_part          [     NumPorts],
    input logic           [         7:0] csr_arb_port_weight[     NumPorts],
    input logic           [NumPorts-1:0] port_take,
    input outcome_t                      tag_outcome_t3     [     NumBanks],
    input credit_return_t                mshr_arb_credit    [   NumBanks+1],
    input part_cfg_t                     csr_arb_part_cfg   [NumPartitions]
);

  localparam int unsigned CountWidth = 12;
  localparam int unsigned RoomWidth = 10;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  // The limit registers take the settings one cycle after reset
  logic reset_q = 1'b1;
  logic settled_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q   <= 1'b0;
    settled_q <= !reset_q;
  end

  assign rst_n = !reset_q;

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic     [NumPorts-1:0] port_permit;
  pipe_op_t                arb_tag_op_i    [     NumBanks];
  logic                    arb_csr_trk_full[NumPartitions];
  logic     [NumPorts-1:0] take_q;

  always_ff @(posedge clk) begin
    if (reset_q) begin
      take_q <= '0;
    end else begin
      take_q <= port_take;
    end
  end

  // The k-th port taking in a cycle reaches I in bank k
  always_comb begin
    int unsigned bank;
    for (int b = 0; b < NumBanks; b++) begin
      arb_tag_op_i[b] = '0;
    end
    bank = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (take_q[p] && (bank < NumBanks)) begin
        arb_tag_op_i[bank].valid  = 1'b1;
        arb_tag_op_i[bank].credit = 1'b1;
        arb_tag_op_i[bank].part   = port_part[p];
        bank                      = bank + 1;
      end
    end
  end

  dh_arb_credit #(
      .NumPorts     (NumPorts),
      .NumPartitions(NumPartitions),
      .NumTrackers  (NumTrackers)
  ) u_credit (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_wait          (port_wait),
      .port_need          (port_need),
      .port_part          (port_part),
      .csr_arb_port_weight(csr_arb_port_weight),
      .port_take          (port_take),
      .port_permit        (port_permit),
      .arb_tag_op_i       (arb_tag_op_i),
      .tag_outcome_t3     (tag_outcome_t3),
      .mshr_arb_credit    (mshr_arb_credit),
      .csr_arb_part_cfg   (csr_arb_part_cfg),
      .arb_csr_trk_full   (arb_csr_trk_full)
  );

  // ===========================================================================
  // Credits held per partition
  // ===========================================================================
  logic      [CountWidth-1:0] held_q      [NumPartitions];
  logic      [CountWidth-1:0] limit       [NumPartitions];
  logic      [           3:0] return_count[NumPartitions];
  logic      [           2:0] take_count  [NumPartitions];
  part_cfg_t                  cfg_q       [NumPartitions];
  part_idx_t                  port_part_q [     NumPorts];

  always_comb begin
    for (int n = 0; n < NumPartitions; n++) begin
      limit[n]        = CountWidth'(csr_arb_part_cfg[n].trk_reserve) +
                        CountWidth'(csr_arb_part_cfg[n].trk_pool_cap);
      return_count[n] = '0;
      take_count[n]   = '0;
      for (int b = 0; b < NumBanks; b++) begin
        if (tag_outcome_t3[b].valid && tag_outcome_t3[b].credit_return &&
            (tag_outcome_t3[b].part == part_idx_t'(n))) begin
          return_count[n] = return_count[n] + 4'd1;
        end
        if (arb_tag_op_i[b].valid && arb_tag_op_i[b].credit &&
            (arb_tag_op_i[b].part == part_idx_t'(n))) begin
          take_count[n] = take_count[n] + 3'd1;
        end
      end
      for (int r = 0; r <= NumBanks; r++) begin
        if (mshr_arb_credit[r].valid && (mshr_arb_credit[r].part == part_idx_t'(n))) begin
          return_count[n] = return_count[n] + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < NumPartitions; n++) begin
      if (reset_q) begin
        held_q[n] <= '0;
      end else begin
        held_q[n] <= held_q[n] + CountWidth'(take_count[n]) - CountWidth'(return_count[n]);
      end
      cfg_q[n] <= csr_arb_part_cfg[n];
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_part_q[p] <= port_part[p];
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Settings change only while the ports are idle, so they are held. A port
  // takes only with its permit, one take per bank, and only held credits
  // come back.
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_env
    always_comb begin
      a_part_in_range : assume (int'(port_part[p]) < NumPartitions);
      if (!reset_q) begin
        a_part_held : assume (port_part[p] == port_part_q[p]);
        a_take_with_permit : assume (!port_take[p] || (port_wait[p] && port_permit[p]));
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_env
    always_comb begin
      a_outcome_in_range :
      assume (!tag_outcome_t3[b].valid || (int'(tag_outcome_t3[b].part) < NumPartitions));
    end
  end

  for (genvar r = 0; r <= NumBanks; r++) begin : g_return_env
    always_comb begin
      a_return_in_range :
      assume (!mshr_arb_credit[r].valid || (int'(mshr_arb_credit[r].part) < NumPartitions));
    end
  end

  for (genvar n = 0; n < NumPartitions; n++) begin : g_part_env
    always_comb begin
      if (!reset_q) begin
        a_settings_held : assume (csr_arb_part_cfg[n] == cfg_q[n]);
        a_return_held : assume (CountWidth'(return_count[n]) <= held_q[n]);
      end
    end
  end

  always_comb begin
    if (!reset_q) begin
      a_one_take_per_bank : assume ($countones(port_take) <= NumBanks);
      a_reserves_fit : assume (u_credit.reserve_sum <= RoomWidth'(NumTrackers));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // booked adds the I-stage takes and the ports holding a permit to the held
  // credits. It stays within the limit only while a partition has no more
  // ports than banks, so it is a lemma of the small size only.
  logic [CountWidth-1:0] booked[NumPartitions];

  always_comb begin
    for (int n = 0; n < NumPartitions; n++) begin
      booked[n] = held_q[n] + CountWidth'(take_count[n]);
      for (int p = 0; p < NumPorts; p++) begin
        if ((int'(port_part[p]) == n) && port_permit[p]) begin
          booked[n] = booked[n] + 1'b1;
        end
      end
    end
  end

  // Credits held beyond the reserves, summed over the partitions, and the
  // shared pool they come from
  logic [CountWidth-1:0] pool_used;
  logic [CountWidth-1:0] pool_size;

  always_comb begin
    pool_used = '0;
    pool_size = CountWidth'(NumTrackers);
    for (int n = 0; n < NumPartitions; n++) begin
      pool_size = pool_size - CountWidth'(csr_arb_part_cfg[n].trk_reserve);
      if (held_q[n] > CountWidth'(csr_arb_part_cfg[n].trk_reserve)) begin
        pool_used = pool_used + held_q[n] - CountWidth'(csr_arb_part_cfg[n].trk_reserve);
      end
    end
  end

  always_comb begin
    if (!reset_q && CheckPool) begin
      a_pool_limit : assert (pool_used <= pool_size);
    end
  end

  // The credit deficit stays within its width. The charges still in the
  // refund delay line bound how far refunds can lift a reloaded counter.
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    int signed deficit;
    int signed pending;

    assign deficit = int'(u_credit.credit_deficit_q[p]);
    assign pending = deficit + $countones(u_credit.take_charged_q[p]);

    always_comb begin
      if (!reset_q) begin
        a_credit_deficit_range :
        assert ((deficit >= int'(CreditDeficitFloor)) && (deficit <= int'(CreditDeficitCeiling)));
        a_credit_deficit_pending : assert (pending <= int'(CreditDeficitCeiling));
      end
    end
  end

  for (genvar n = 0; n < NumPartitions; n++) begin : g_part
    always_comb begin
      if (!reset_q) begin
        a_part_limit : assert (held_q[n] <= limit[n]);
        a_held_count : assert (u_credit.held_q[n] == RoomWidth'(held_q[n]));
        if (settled_q) begin
          a_limit_loaded : assert (u_credit.limit_q[n] == RoomWidth'(limit[n]));
          a_reserve_loaded :
          assert (u_credit.reserve_q[n] == RoomWidth'(csr_arb_part_cfg[n].trk_reserve));
        end
        if (CheckBooked) begin
          a_booked_limit : assert (booked[n] <= limit[n]);
        end
      end
    end
  end

endmodule

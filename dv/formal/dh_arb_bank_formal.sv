// -----------------------------------------------------------------------------
// dh_arb_bank_formal.sv : bank pick and deficit proof wrapper
// -----------------------------------------------------------------------------
module dh_arb_bank_formal
  import dh_pkg::*;
  import dh_arb_pkg::*;
#(
    parameter int unsigned NumPorts = 3
) (
    input logic                          clk,
    input port_req_t                     port_req           [NumPorts],
    input logic       [    NumPorts-1:0] port_present,
    input logic       [NumWayGroups-1:0] port_groups        [NumPorts],
    input part_idx_t                     port_part          [NumPorts],
    input logic       [    NumPorts-1:0] port_credit_ok,
    input logic       [    NumPorts-1:0] port_needs_credit,
    input logic       [    NumPorts-1:0] port_hold,
    input logic       [    NumPorts-1:0] port_kept,
    input logic       [    NumPorts-1:0] port_front,
    input logic       [    NumPorts-1:0] port_older         [NumPorts],
    input logic       [             7:0] csr_arb_port_weight[NumPorts],
    input pipe_op_t                      snp_op,
    input pipe_op_t                      flush_op,
    input logic                          flush_present,
    input logic                          fill_req,
    input logic                          fill_group
);

  localparam int unsigned InterlockDepth = 8;
  localparam int unsigned PassWidth = unsigned'($clog2(NumPorts + 1));

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic reset_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  assign rst_n = !reset_q;

  // ===========================================================================
  // Units
  // ===========================================================================
  // Write data does not steer the pick, so it is tied off
  line_data_t                port_wdata      [      NumPorts];
  line_strb_t                port_wstrb      [      NumPorts];
  logic       [NumPorts-1:0] port_has_deficit;
  logic       [NumPorts-1:0] port_due;
  logic       [NumPorts-1:0] port_turn_owed;
  logic       [NumPorts-1:0] port_accept;
  logic                      snp_ready;
  logic                      flush_ready;
  logic                      fill_grant;
  logic                      hist_valid      [InterlockDepth];
  line_addr_t                hist_addr       [InterlockDepth];
  pipe_op_t                  op_i;
  line_data_t                wdata_i;
  line_strb_t                wstrb_i;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_wdata[p] = '0;
      port_wstrb[p] = '0;
    end
  end

  dh_arb_bank #(
      .NumPorts      (NumPorts),
      .InterlockDepth(InterlockDepth)
  ) u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_req         (port_req),
      .port_wdata       (port_wdata),
      .port_wstrb       (port_wstrb),
      .port_present     (port_present),
      .port_groups      (port_groups),
      .port_part        (port_part),
      .port_credit_ok   (port_credit_ok),
      .port_needs_credit(port_needs_credit),
      .port_has_deficit (port_turn_owed),
      .port_front       (port_front),
      .port_older       (port_older),
      .port_accept      (port_accept),
      .snp_op           (snp_op),
      .snp_ready        (snp_ready),
      .flush_op         (flush_op),
      .flush_present    (flush_present),
      .flush_ready      (flush_ready),
      .fill_req         (fill_req),
      .fill_group       (fill_group),
      .fill_grant       (fill_grant),
      .hist_valid       (hist_valid),
      .hist_addr        (hist_addr),
      .op_i             (op_i),
      .wdata_i          (wdata_i),
      .wstrb_i          (wstrb_i)
  );

  dh_arb_wrr #(
      .NumPorts(NumPorts)
  ) u_wrr (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_arb_port_weight(csr_arb_port_weight),
      .port_hold          (port_hold),
      .port_kept          (port_kept),
      .port_accept        (port_accept),
      .port_has_deficit   (port_has_deficit),
      .port_due           (port_due)
  );

  // As in dh_arb, a due kept write counts as owed in the bank pick
  assign port_turn_owed = port_has_deficit | port_due;

  // ===========================================================================
  // Environment
  // ===========================================================================
  // dh_arb raises port_hold for every valid head with a credit or no need
  // of one, which covers every port present in the bank.
  always_comb begin
    if (!reset_q) begin
      a_present_holds : assume (((port_present & port_credit_ok) & ~port_hold) == '0);
    end
  end

  // dh_arb puts a kept head in front only while it is owed, and its age
  // matrix orders the heads, with heads new in one cycle of one age
  for (genvar p = 0; p < NumPorts; p++) begin : g_front_env
    always_comb begin
      if (!reset_q) begin
        a_front_owed : assume (!port_front[p] || (port_kept[p] && port_turn_owed[p]));
      end
    end

    for (genvar q = 0; q < NumPorts; q++) begin : g_older
      always_comb begin
        if (!reset_q) begin
          a_older_one_way : assume (!(port_older[p][q] && port_older[q][p]));
        end
      end

      for (genvar r = 0; r < NumPorts; r++) begin : g_third
        always_comb begin
          if (!reset_q && port_older[p][q] && port_older[q][r]) begin
            a_older_transitive : assume (port_older[p][r]);
          end
          // heads that arrived in one cycle are of one age
          if (!reset_q && !port_older[p][q] && !port_older[q][p] && !port_older[q][r] &&
              !port_older[r][q]) begin
            a_same_age_transitive : assume (!port_older[p][r] && !port_older[r][p]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Ready ports and waiting counts
  // ===========================================================================
  // A port is ready when it is present, has its credit, its way groups are
  // clear of the RMW reservation and of a granted fill, and no waiting snoop
  // or flush op holds back its partial write or atomic. The bound is that a
  // port that stays ready with deficit left is picked within NumPorts cycles
  // in which no snoop or urgent replay is picked and no snoop is in its first
  // cycle. passed counts the cycles it has waited.
  logic [NumWayGroups-1:0] groups_busy;
  logic [    NumPorts-1:0] port_ready;
  logic [    NumPorts-1:0] port_urgent;
  logic                    urgent_pick;
  logic [    NumPorts-1:0] port_owed;
  logic [    NumPorts-1:0] port_lead;
  logic                    lead_pick;
  logic [    NumPorts-1:0] [PassWidth-1:0] passed_q;

  always_comb begin
    groups_busy = u_bank.rmw_now;
    if (fill_grant) begin
      groups_busy[fill_group] = 1'b1;
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_ready[p] = port_present[p] && port_credit_ok[p] && !u_bank.port_held[p] &&
                      ((port_groups[p] & groups_busy) == '0);
    end
    port_owed   = port_ready & port_turn_owed;
    port_urgent = port_ready & u_bank.port_urgent_req;
    urgent_pick = (port_accept & port_urgent) != '0;
    port_lead   = port_ready & port_front;
    lead_pick   = !urgent_pick && ((port_accept & port_lead) != '0);
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (reset_q || !port_owed[p] || port_accept[p]) begin
        passed_q[p] <= '0;
      end else if (!snp_ready && !u_bank.snoop_fresh && !urgent_pick && !lead_pick) begin
        passed_q[p] <= passed_q[p] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Snoop and flush waits
  // ===========================================================================
  // Runs of cycles in which a snoop or flush op clear of the interlock is not
  // picked. A flush run skips the cycles the bank gives a snoop, a fill, an
  // urgent replay or a port with deficit, which rank ahead of it.
  localparam int unsigned HoldBound = 6;

  logic       flush_passed;
  logic [2:0] snoop_wait_q;
  logic [2:0] flush_wait_q;

  assign flush_passed = snp_ready || u_bank.snoop_fresh || fill_grant || urgent_pick || lead_pick ||
                        ((port_accept & port_turn_owed) != '0);

  always_ff @(posedge clk) begin
    if (reset_q || !u_bank.snoop_clear || snp_ready) begin
      snoop_wait_q <= '0;
    end else if (int'(snoop_wait_q) <= HoldBound) begin
      snoop_wait_q <= snoop_wait_q + 1'b1;
    end
    if (reset_q || !flush_present || !u_bank.flush_clear || flush_ready) begin
      flush_wait_q <= '0;
    end else if (!flush_passed && int'(flush_wait_q) <= HoldBound) begin
      flush_wait_q <= flush_wait_q + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [2:0] pick_kinds;

  assign pick_kinds = {snp_ready, |port_accept, flush_ready};

  always_comb begin
    if (!reset_q) begin
      a_one_port_per_bank : assert ((port_accept & (port_accept - 1'b1)) == '0);
      a_one_pick_per_bank : assert ((pick_kinds & (pick_kinds - 1'b1)) == '0);
      a_accept_ready : assert ((port_accept & ~port_ready) == '0);
      a_snoop_ready_needs_valid : assert (!snp_ready || snp_op.valid);
      a_flush_ready_needs_request : assert (!flush_ready || flush_present);
      a_fill_grant_needs_request : assert (!fill_grant || fill_req);
      if (port_owed != '0) begin
        a_owed_first : assert ((port_accept & ~port_owed & ~port_urgent & ~port_lead) == '0);
      end
      if ((port_lead != '0) && (port_urgent == '0) && !snp_ready && !u_bank.snoop_fresh) begin
        a_lead_first : assert ((port_accept & ~port_lead) == '0 && port_accept != '0);
      end
      if ((port_urgent != '0) && !snp_ready && !u_bank.snoop_fresh) begin
        a_urgent_first : assert (urgent_pick);
      end
      if ((port_ready != '0) && !snp_ready && !u_bank.snoop_fresh) begin
        a_work_conserving : assert ((port_accept != '0) || flush_ready);
      end
      if (u_bank.snoop_fresh) begin
        a_fresh_snoop_alone : assert ((port_accept == '0) && !flush_ready);
      end
      a_snoop_within : assert (int'(snoop_wait_q) <= HoldBound);
      a_flush_within : assert (int'(flush_wait_q) <= HoldBound);
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    always_comb begin
      if (!reset_q) begin
        a_served_within : assert (int'(passed_q[p]) < NumPorts);
        a_deficit_range :
        assert ((u_wrr.deficit_q[p] >= DeficitFloor) && (u_wrr.deficit_q[p] <= deficit_t'(255)));
      end
    end
  end

endmodule

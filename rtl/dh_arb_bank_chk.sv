// -----------------------------------------------------------------------------
// dh_arb_bank_chk.sv : assertions for one bank's pick
// -----------------------------------------------------------------------------
module dh_arb_bank_chk
  import dh_pkg::*;
#(
    parameter int unsigned NumPorts = DefaultPorts
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic       [    NumPorts-1:0] port_present,
    input logic       [NumWayGroups-1:0] port_groups  [NumPorts],
    input logic       [    NumPorts-1:0] port_credit_ok,
    input logic       [    NumPorts-1:0] port_has_deficit,
    input logic       [    NumPorts-1:0] port_front,
    input logic       [    NumPorts-1:0] port_older   [NumPorts],
    input logic       [    NumPorts-1:0] port_accept,
    input logic                          snp_valid,
    input line_addr_t                    snp_addr,
    input logic                          snp_ready,
    input logic                          flush_present,
    input logic                          flush_ready,
    input logic                          fill_req,
    input logic                          fill_group,
    input logic                          fill_grant,
    input logic       [NumWayGroups-1:0] rmw_now,
    input logic       [    NumPorts-1:0] port_held,
    input logic       [    NumPorts-1:0] port_urgent_req,
    input logic                          snoop_clear,
    input logic                          snoop_fresh,
    input logic                          flush_clear
);

  localparam int unsigned PassWidth = unsigned'($clog2(NumPorts + 1));
  localparam int unsigned HoldBound = 6;
  localparam int unsigned HoldWidth = unsigned'($clog2(HoldBound + 2));

  // Checks start one cycle after reset. rst_n disables them as well, because
  // this flop holds a random value until the first clock edge under reset.
  logic check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Ready ports and waiting counts
  // ===========================================================================
  // A port is ready when it is present, has its credit, its way groups are
  // clear of the RMW reservation and of a granted fill, and no waiting snoop
  // or flush op holds back its partial write or atomic. The bound is that a
  // port that stays ready with deficit left is picked within NumPorts cycles
  // in which no snoop, urgent replay or owed kept write is picked and no
  // snoop is in its first cycle. passed counts the cycles it has waited.
  logic [NumWayGroups-1:0]                groups_busy;
  logic [    NumPorts-1:0]                port_ready;
  logic [    NumPorts-1:0]                port_urgent;
  logic                                   urgent_pick;
  logic [    NumPorts-1:0]                port_owed;
  logic [    NumPorts-1:0]                port_lead;
  logic                                   lead_pick;
  logic [    NumPorts-1:0]                lead_older;
  logic [    NumPorts-1:0][PassWidth-1:0] passed_q;
  logic [             2:0]                pick_kinds;

  always_comb begin
    groups_busy = rmw_now;
    if (fill_grant) begin
      groups_busy[fill_group] = 1'b1;
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_ready[p] = port_present[p] && port_credit_ok[p] && !port_held[p] &&
                      ((port_groups[p] & groups_busy) == '0);
    end
    port_owed   = port_ready & port_has_deficit;
    port_urgent = port_ready & port_urgent_req;
    urgent_pick = (port_accept & port_urgent) != '0;
    port_lead   = port_ready & port_front & ~port_urgent_req;
    lead_pick   = (port_accept & port_lead) != '0;
    lead_older  = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (port_accept[p]) begin
        lead_older = port_older[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!port_owed[p] || port_accept[p]) begin
          passed_q[p] <= '0;
        end else if (!snp_ready && !snoop_fresh && !urgent_pick && !lead_pick) begin
          passed_q[p] <= passed_q[p] + 1'b1;
        end
      end
    end
  end

  assign pick_kinds = {snp_ready, |port_accept, flush_ready};

  // ===========================================================================
  // Snoop and flush waits
  // ===========================================================================
  // Runs of cycles in which a snoop or flush op clear of the interlock is not
  // picked. A flush run skips the cycles the bank gives a snoop, a fill, an
  // urgent replay or a port with deficit, which rank ahead of it.
  logic                 flush_passed;
  logic [HoldWidth-1:0] snoop_wait_q;
  logic [HoldWidth-1:0] flush_wait_q;

  assign flush_passed = snp_ready || snoop_fresh || fill_grant || urgent_pick ||
                        ((port_accept & port_has_deficit) != '0);

  // presented snoop changed
  line_addr_t snp_addr_q;
  logic       snoop_moved;

  always_ff @(posedge clk) begin
    snp_addr_q <= snp_addr;
  end

  assign snoop_moved = !snp_valid || (snp_addr != snp_addr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_wait_q <= '0;
      flush_wait_q <= '0;
    end else begin
      if (!snoop_clear || snp_ready) begin
        snoop_wait_q <= '0;
      end else if (int'(snoop_wait_q) <= HoldBound) begin
        snoop_wait_q <= snoop_wait_q + 1'b1;
      end
      if (!flush_present || !flush_clear || flush_ready) begin
        flush_wait_q <= '0;
      end else if (!flush_passed && int'(flush_wait_q) <= HoldBound) begin
        flush_wait_q <= flush_wait_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Grants
  // ===========================================================================
  a_one_port_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) $onehot0(port_accept))
  else $error("dh_arb_bank: two ports picked");

  a_one_pick_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) $onehot0(pick_kinds))
  else $error("dh_arb_bank: two lookup ops picked");

  a_accept_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) (port_accept & ~port_ready) == '0)
  else $error("dh_arb_bank: port picked without a ready request");

  a_snoop_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) snp_ready |-> snp_valid)
  else $error("dh_arb_bank: snoop ready without a snoop");

  a_flush_ready_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) flush_ready |-> flush_present)
  else $error("dh_arb_bank: flush ready without a flush op");

  a_fill_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) fill_grant |-> fill_req)
  else $error("dh_arb_bank: fill grant without a request");

  // ===========================================================================
  // Ranks and service bound
  // ===========================================================================
  a_owed_first :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   port_owed != '0 |-> (port_accept & ~port_owed & ~port_urgent) == '0)
  else $error("dh_arb_bank: port without deficit picked over one with deficit");

  a_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   port_urgent != '0 && !snp_ready && !snoop_fresh |-> urgent_pick)
  else $error("dh_arb_bank: urgent replay passed over");

  a_lead_first :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   port_lead != '0 && port_urgent == '0 && !snp_ready && !snoop_fresh |-> lead_pick)
  else $error("dh_arb_bank: owed kept write passed over");

  a_lead_oldest :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   lead_pick |-> (lead_older & port_lead) == '0)
  else $error("dh_arb_bank: owed kept write picked over an older one");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   port_ready != '0 && !snp_ready && !snoop_fresh |-> port_accept != '0 || flush_ready)
  else $error("dh_arb_bank: ready port left idle");

  // A snoop in its first cycle is picked or the bank idles, so no write to
  // its line can pass it before the line is held
  a_fresh_snoop_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   snoop_fresh |-> port_accept == '0 && !flush_ready)
  else $error("dh_arb_bank: pick beside a snoop in its first cycle");

  a_snoop_within :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) int'(snoop_wait_q) <= HoldBound)
  else $error("dh_arb_bank: snoop clear of the interlock waited over %0d cycles", HoldBound);

  // A waiting snoop that is clear of the interlock must stay clear, so no
  // write to its line may overtake it.
  a_snoop_stays_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   snoop_clear && !snp_ready |=> snoop_clear || snoop_moved)
  else $error("dh_arb_bank: snoop clear of the interlock interlocked again by a write to its line");

  a_flush_within :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) int'(flush_wait_q) <= HoldBound)
  else $error("dh_arb_bank: flush op clear of the interlock passed over %0d times", HoldBound);

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_served_within :
    assert property (@(posedge clk) disable iff (!rst_n || !check_q) int'(passed_q[p]) < NumPorts)
    else $error("dh_arb_bank: port %0d with deficit passed over %0d times", p, NumPorts);
  end

endmodule

bind dh_arb_bank dh_arb_bank_chk #(
    .NumPorts(NumPorts)
) u_bank_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_present    (port_present),
    .port_groups     (port_groups),
    .port_credit_ok  (port_credit_ok),
    .port_has_deficit(port_has_deficit),
    .port_front      (port_front),
    .port_older      (port_older),
    .port_accept     (port_accept),
    .snp_valid       (snp_op.valid),
    .snp_addr        (snp_op.addr),
    .snp_ready       (snp_ready),
    .flush_present   (flush_present),
    .flush_ready     (flush_ready),
    .fill_req        (fill_req),
    .fill_group      (fill_group),
    .fill_grant      (fill_grant),
    .rmw_now         (rmw_now),
    .port_held       (port_held),
    .port_urgent_req (port_urgent_req),
    .snoop_clear     (snoop_clear),
    .snoop_fresh     (snoop_fresh),
    .flush_clear     (flush_clear)
);

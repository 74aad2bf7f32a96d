// -----------------------------------------------------------------------------
// dh_arb_bank.sv : one bank's lookup-lane pick and fill grant
// -----------------------------------------------------------------------------
module dh_arb_bank
  import dh_pkg::*;
#(
    parameter int unsigned NumPorts       = DefaultPorts,
    parameter int unsigned InterlockDepth = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // port requests, already steered to this bank
    input  port_req_t                     port_req         [      NumPorts],
    input  line_data_t                    port_wdata       [      NumPorts],
    input  line_strb_t                    port_wstrb       [      NumPorts],
    input  logic       [    NumPorts-1:0] port_present,
    input  logic       [NumWayGroups-1:0] port_groups      [      NumPorts],
    input  part_idx_t                     port_part        [      NumPorts],
    input  logic       [    NumPorts-1:0] port_credit_ok,
    input  logic       [    NumPorts-1:0] port_needs_credit,
    input  logic       [    NumPorts-1:0] port_has_deficit,
    // owed kept heads, and for each port the ports whose heads are older
    input  logic       [    NumPorts-1:0] port_front,
    input  logic       [    NumPorts-1:0] port_older       [      NumPorts],
    output logic       [    NumPorts-1:0] port_accept,
    // snoop, flush and fill lanes
    input  pipe_op_t                      snp_op,
    output logic                          snp_ready,
    input  pipe_op_t                      flush_op,
    input  logic                          flush_present,
    output logic                          flush_ready,
    input  logic                          fill_req,
    input  logic                          fill_group,
    output logic                          fill_grant,
    // same-line interlock window
    output logic                          hist_valid       [InterlockDepth],
    output line_addr_t                    hist_addr        [InterlockDepth],
    // I stage
    output pipe_op_t                      op_i,
    output line_data_t                    wdata_i,
    output line_strb_t                    wstrb_i
);

  localparam int unsigned ResvDepth = 5;
  localparam int unsigned PortSelWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  typedef enum logic [1:0] {
    PickNone  = 2'd0,
    PickSnoop = 2'd1,
    PickFlush = 2'd2,
    PickPort  = 2'd3
  } pick_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic writes_line(op_kind_e kind);
    return (kind == OpWrite) || (kind == OpAtomic);
  endfunction

  function automatic logic line_interlocked(line_addr_t addr, logic valid[InterlockDepth],
                                            line_addr_t entry[InterlockDepth]);
    logic found;
    found = 1'b0;
    for (int k = 0; k < InterlockDepth; k++) begin
      found = found | (valid[k] && entry[k] == addr);
    end
    return found;
  endfunction

  // ===========================================================================
  // Data-port reservations
  // ===========================================================================
  // Bit 0 is the cycle three ahead, when an op picked now uses the data port;
  // a partial write or atomic picked now takes bit 4 again at D5.
  logic [   ResvDepth-1:0] resv_q [NumWayGroups];
  logic [NumWayGroups-1:0] rmw_now;

  always_comb begin
    for (int g = 0; g < NumWayGroups; g++) begin
      rmw_now[g] = resv_q[g][0];
    end
  end

  // ===========================================================================
  // Fill grant
  // ===========================================================================
  logic snoop_clear;
  logic snoop_go;
  logic fill_want;
  logic flush_clear;

  assign snoop_clear = snp_op.valid && !line_interlocked(snp_op.addr, hist_valid, hist_addr);
  assign snoop_go = snoop_clear && (rmw_now == '0);
  assign fill_want = fill_req && !rmw_now[fill_group];
  assign fill_grant = fill_want && !snoop_go;

  assign flush_clear = (flush_op.kind == OpFlushWay) || (flush_op.kind == OpCacheFlush) ||
                       !line_interlocked(
      flush_op.addr, hist_valid, hist_addr
  );

  // ===========================================================================
  // Reservation and snoop line holds
  // ===========================================================================
  // A snoop or flush op that waited in the last cycle, clear of the interlock,
  // holds back every new partial write and atomic, so the data ports drain
  // within ResvDepth cycles. The flags are registered to keep the interlock
  // compare and the pick out of the port pick.
  //
  // A write or atomic to the line of a waiting snoop is held as well.
  // Otherwise it could be picked in a cycle the snoop waits for the data
  // ports and interlock the line again, which repeats at each release. The
  // line is compared from a registered copy of the presented snoop, to keep
  // the snoop input off the port pick. A snoop not presented in the cycle
  // before has no copy yet, so in its first cycle the bank picks the snoop
  // or nothing.
  logic                snoop_known_q;
  snoop_idx_t          snoop_idx_q;
  line_addr_t          snoop_line_q;
  logic                snoop_fresh;
  logic                snoop_hold_q;
  logic                flush_hold_q;
  logic                resv_hold;
  logic [NumPorts-1:0] port_rmw;
  logic [NumPorts-1:0] port_snooped;
  logic [NumPorts-1:0] port_held;
  logic [NumPorts-1:0] port_urgent_req;

  assign resv_hold   = snoop_hold_q || flush_hold_q;
  assign snoop_fresh = snp_op.valid && !(snoop_known_q && (snp_op.snp_idx == snoop_idx_q));

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_rmw[p]     = (port_req[p].kind == OpAtomic) ||
                        ((port_req[p].kind == OpWrite) && !port_req[p].full);
      port_snooped[p] = snoop_known_q && writes_line(port_req[p].kind) &&
                        (port_req[p].addr == snoop_line_q);
      port_held[p]    = (resv_hold && port_rmw[p]) || port_snooped[p];
      port_urgent_req[p] = port_req[p].urgent;
    end
  end

  // ===========================================================================
  // Pick for each fill case
  // ===========================================================================
  // The fill lane's request arrives late in the cycle, so the pick is formed
  // for every group the fill may take and for no fill, and the fill request
  // only selects among them. The free groups of a case assume its fill is
  // granted. A snoop that takes the fill's turn also takes the slot, so no
  // port or flush is picked on them then, and the snoop's interlock compare
  // stays off the port pick.
  //
  // Every class of a port's operations competes in the port's own turn.
  // Flush operations sit between ports that are owed a slot and ports that
  // are not, so a flush never takes an owed slot yet always progresses. An
  // urgent replay, which a parked snoop waits for, follows the snoop ahead of
  // every port turn. It is charged to its port but leaves the rotation
  // pointer alone, so the port whose turn it took is served next.
  //
  // An owed kept write comes next, oldest head first and lowest port on a
  // tie. It also leaves the pointer alone. Age order rather than rotation
  // keeps a port that was picked after the write's release from going ahead
  // of it again.
  localparam int unsigned NumCases = NumWayGroups + 1;
  localparam int unsigned CaseWidth = $clog2(NumCases);

  logic      [PortSelWidth-1:0] rr_q;
  logic      [   CaseWidth-1:0] fill_case;
  pick_e                        case_pick      [NumCases];
  logic                         case_urgent    [NumCases];
  logic                         case_front     [NumCases];
  logic      [    NumPorts-1:0] case_port_pick [NumCases];
  port_idx_t                    case_pick_index[NumCases];
  pick_e                        pick;
  logic                         pick_urgent;
  logic                         pick_front;
  logic      [    NumPorts-1:0] port_pick;
  port_idx_t                    pick_index;

  for (genvar c = 0; c < NumCases; c++) begin : g_case
    logic [NumWayGroups-1:0] groups_free;
    logic [    NumPorts-1:0] port_fit;
    logic [    NumPorts-1:0] port_ready;
    logic [    NumPorts-1:0] port_urgent;
    logic [    NumPorts-1:0] port_owed;
    logic [    NumPorts-1:0] port_lead;
    logic [    NumPorts-1:0] urgent_pick;
    logic [    NumPorts-1:0] lead_pick;
    logic [    NumPorts-1:0] owed_pick;
    logic [    NumPorts-1:0] ready_pick;
    logic                    flush_go;

    always_comb begin
      groups_free = ~rmw_now & ~NumWayGroups'(1 << c);
      for (int p = 0; p < NumPorts; p++) begin
        port_fit[p]   = (port_groups[p] & ~groups_free) == '0;
        port_ready[p] = port_present[p] && port_fit[p] && port_credit_ok[p] && !port_held[p];
        port_urgent[p] = port_ready[p] && port_urgent_req[p];
      end
      port_owed = port_ready & port_has_deficit;
      port_lead = port_ready & port_front;
      flush_go  = flush_present && (groups_free == '1) && flush_clear;
    end

    // Oldest owed kept head
    always_comb begin
      for (int p = 0; p < NumPorts; p++) begin
        lead_pick[p] = port_lead[p];
        for (int q = 0; q < NumPorts; q++) begin
          if (q != p && port_lead[q] && (port_older[p][q] || (q < p && !port_older[q][p]))) begin
            lead_pick[p] = 1'b0;
          end
        end
      end
    end

    dh_arb_rotate #(
        .Width(NumPorts)
    ) u_urgent_rotate (
        .request(port_urgent),
        .start  (rr_q),
        .grant  (urgent_pick)
    );

    dh_arb_rotate #(
        .Width(NumPorts)
    ) u_owed_rotate (
        .request(port_owed),
        .start  (rr_q),
        .grant  (owed_pick)
    );

    dh_arb_rotate #(
        .Width(NumPorts)
    ) u_ready_rotate (
        .request(port_ready),
        .start  (rr_q),
        .grant  (ready_pick)
    );

    always_comb begin
      case_pick[c]      = PickNone;
      case_urgent[c]    = 1'b0;
      case_front[c]     = 1'b0;
      case_port_pick[c] = '0;
      if (snoop_go) begin
        case_pick[c] = PickSnoop;
      end else if (snoop_fresh) begin
        case_pick[c] = PickNone;
      end else if (|port_urgent) begin
        case_pick[c]      = PickPort;
        case_urgent[c]    = 1'b1;
        case_port_pick[c] = urgent_pick;
      end else if (|port_lead) begin
        case_pick[c]      = PickPort;
        case_front[c]     = 1'b1;
        case_port_pick[c] = lead_pick;
      end else if (|port_owed) begin
        case_pick[c]      = PickPort;
        case_port_pick[c] = owed_pick;
      end else if (flush_go) begin
        case_pick[c] = PickFlush;
      end else if (|port_ready) begin
        case_pick[c]      = PickPort;
        case_port_pick[c] = ready_pick;
      end
      case_pick_index[c] = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (case_port_pick[c][p]) begin
          case_pick_index[c] = port_idx_t'(p);
        end
      end
    end
  end

  always_comb begin
    fill_case   = fill_want ? CaseWidth'(fill_group) : CaseWidth'(NumWayGroups);
    pick        = case_pick[fill_case];
    pick_urgent = case_urgent[fill_case];
    pick_front  = case_front[fill_case];
    port_pick   = case_port_pick[fill_case];
    pick_index  = case_pick_index[fill_case];
  end

  assign port_accept = port_pick;
  assign snp_ready   = (pick == PickSnoop);
  assign flush_ready = (pick == PickFlush);

  // ===========================================================================
  // Op build
  // ===========================================================================
  pipe_op_t  op_pick;
  logic      rmw_pick;
  // both_groups is already folded into port_groups
  /* verilator lint_off UNUSEDSIGNAL */
  port_req_t req_pick;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    req_pick = port_req[PortSelWidth'(pick_index)];
    op_pick  = '0;
    unique case (pick)
      PickSnoop: begin
        op_pick        = snp_op;
        op_pick.credit = 1'b0;
        op_pick.groups = '1;
      end
      PickFlush: begin
        op_pick        = flush_op;
        op_pick.credit = 1'b0;
        op_pick.groups = '1;
      end
      PickPort: begin
        op_pick.valid  = 1'b1;
        op_pick.src    = SrcPort;
        op_pick.kind   = req_pick.kind;
        op_pick.addr   = req_pick.addr;
        op_pick.port   = pick_index;
        op_pick.slot   = req_pick.slot;
        op_pick.part   = port_part[PortSelWidth'(pick_index)];
        op_pick.alloc  = req_pick.alloc;
        op_pick.full   = req_pick.full;
        op_pick.amo    = req_pick.amo;
        op_pick.replay = req_pick.replay;
        op_pick.trk    = req_pick.trk;
        op_pick.credit = port_needs_credit[PortSelWidth'(pick_index)];
        op_pick.groups = port_groups[PortSelWidth'(pick_index)];
      end
      default: op_pick = '0;
    endcase
    op_pick.valid = (pick != PickNone);
    rmw_pick      = (pick == PickPort) &&
                    ((req_pick.kind == OpAtomic) || ((req_pick.kind == OpWrite) && !req_pick.full));
  end

  // ===========================================================================
  // State
  // ===========================================================================
  logic     op_valid_q;
  pipe_op_t op_payload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
      for (int g = 0; g < NumWayGroups; g++) begin
        resv_q[g] <= '0;
      end
      for (int k = 0; k < InterlockDepth; k++) begin
        hist_valid[k] <= 1'b0;
      end
      op_valid_q <= 1'b0;
      snoop_known_q <= 1'b0;
      snoop_hold_q <= 1'b0;
      flush_hold_q <= 1'b0;
    end else begin
      if ((pick == PickPort) && !pick_urgent && !pick_front) begin
        rr_q <= (pick_index == port_idx_t'(NumPorts - 1)) ? '0 : PortSelWidth'(pick_index + 1'b1);
      end
      for (int g = 0; g < NumWayGroups; g++) begin
        resv_q[g] <= {rmw_pick && op_pick.groups[g], resv_q[g][ResvDepth-1:1]};
      end
      hist_valid[0] <= (pick == PickPort) && writes_line(req_pick.kind);
      for (int k = 1; k < InterlockDepth; k++) begin
        hist_valid[k] <= hist_valid[k-1];
      end
      op_valid_q <= op_pick.valid;
      snoop_known_q <= snp_op.valid && !snoop_go;
      snoop_hold_q <= snoop_clear && !snoop_go;
      flush_hold_q <= flush_present && flush_clear && (pick != PickFlush);
    end
  end

  // Snoop copy, loaded with every presented snoop
  always_ff @(posedge clk) begin
    if (snp_op.valid) begin
      snoop_idx_q  <= snp_op.snp_idx;
      snoop_line_q <= snp_op.addr;
    end
  end

  always_ff @(posedge clk) begin
    hist_addr[0] <= req_pick.addr;
    for (int k = 1; k < InterlockDepth; k++) begin
      hist_addr[k] <= hist_addr[k-1];
    end
  end

  // Payload flops load only with a pick; valid above is reset
  always_ff @(posedge clk) begin
    if (op_pick.valid) begin
      op_payload_q <= op_pick;
    end
    if (pick == PickPort) begin
      wdata_i <= port_wdata[PortSelWidth'(pick_index)];
      wstrb_i <= port_wstrb[PortSelWidth'(pick_index)];
    end
  end

  always_comb begin
    op_i       = op_payload_q;
    op_i.valid = op_valid_q;
  end

endmodule

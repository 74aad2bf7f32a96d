// -----------------------------------------------------------------------------
// dh_arb.sv : lookup-lane arbiter, credits and data-port schedule
// -----------------------------------------------------------------------------
module dh_arb
  import dh_pkg::*;
  import dh_arb_pkg::*;
#(
    parameter int unsigned NumPorts      = DefaultPorts,
    parameter int unsigned NumPartitions = DefaultPartitions,
    parameter int unsigned NumTrackers   = DefaultTrackers
) (
    input  logic                 clk,
    // rst_n also disables the bound assertions
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // engine ports
    input  logic                 port_arb_req_valid [     NumPorts],
    input  port_req_t            port_arb_req       [     NumPorts],
    input  line_data_t           port_arb_req_wdata [     NumPorts],
    input  line_strb_t           port_arb_req_wstrb [     NumPorts],
    output logic                 arb_port_req_ready [     NumPorts],
    // snoops and flush
    input  pipe_op_t             snp_arb_op         [     NumBanks],
    output logic                 arb_snp_ready      [     NumBanks],
    input  pipe_op_t             csr_arb_flush_op,
    output logic                 arb_csr_flush_ready,
    // fill lane
    input  logic                 mshr_arb_fill_req  [     NumBanks],
    input  logic                 mshr_arb_fill_group[     NumBanks],
    output logic                 arb_mshr_fill_grant[     NumBanks],
    // I stage
    output pipe_op_t             arb_tag_op_i       [     NumBanks],
    output line_data_t           arb_data_wdata_i   [     NumBanks],
    output line_strb_t           arb_data_wstrb_i   [     NumBanks],
    // credits and configuration
    input  outcome_t             tag_outcome_t3     [     NumBanks],
    input  credit_return_t       mshr_arb_credit    [   NumBanks+1],
    input  part_idx_t            csr_arb_port_part  [     NumPorts],
    input  logic           [7:0] csr_arb_port_weight[     NumPorts],
    input  part_cfg_t            csr_arb_part_cfg   [NumPartitions],
    output logic                 arb_csr_trk_full   [NumPartitions]
);

  localparam int unsigned InterlockDepth = 8;
  localparam int unsigned PartSelWidth = (NumPartitions > 1) ? $clog2(NumPartitions) : 1;

  // ===========================================================================
  // Request stages
  // ===========================================================================
  logic                      req_valid         [NumPorts];
  port_req_t                 req               [NumPorts];
  line_data_t                req_wdata         [NumPorts];
  line_strb_t                req_wstrb         [NumPorts];
  logic       [NumPorts-1:0] port_accept;
  logic       [NumPorts-1:0] port_permit;
  logic       [NumPorts-1:0] port_needs_credit;
  logic       [NumPorts-1:0] port_stage_credit;
  logic                      flush_valid;
  pipe_op_t                  flush_q;
  logic                      flush_take;
  pipe_op_t                  flush_op;

  // Snoop parks of T3 are compared with the request stages one cycle later
  // from a register, to keep the outcome input off the bank pick. A replay
  // then becomes urgent in the cycle after the park on its tracker.
  logic     [NumBanks-1:0] snoop_park_q;
  trk_idx_t                snoop_trk_q  [NumBanks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_park_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        snoop_park_q[b] <= snoop_parks_on(tag_outcome_t3[b], tag_outcome_t3[b].trk);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (snoop_parks_on(tag_outcome_t3[b], tag_outcome_t3[b].trk)) begin
        snoop_trk_q[b] <= tag_outcome_t3[b].trk;
      end
    end
  end

  function automatic logic urged(logic replay, logic [BankWidth-1:0] bank, trk_idx_t trk,
                                 logic [NumBanks-1:0] park, trk_idx_t park_trk[NumBanks]);
    return replay && park[bank] && (park_trk[bank] == trk);
  endfunction

  function automatic port_req_t with_urgent(port_req_t request, logic urgent);
    port_req_t out;
    out        = request;
    out.urgent = urgent;
    return out;
  endfunction

  for (genvar p = 0; p < NumPorts; p++) begin : g_req
    port_entry_t port_entry;
    port_entry_t head_entry;
    // Only the replay, line and tracker of the held entries are read here
    /* verilator lint_off UNUSEDSIGNAL */
    port_entry_t spare_entry;
    port_entry_t aside_entry;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        spare_valid;
    logic        aside_valid;
    logic        head_urgent;
    logic        head_urge;
    logic        spare_urge;
    logic        aside_urge;
    logic        port_credit;
    logic        port_urgent;

    assign port_entry = '{
            req: port_arb_req[p],
            wdata: port_arb_req_wdata[p],
            wstrb: port_arb_req_wstrb[p]
        };
    assign port_credit = needs_credit(port_arb_req[p].kind, port_arb_req[p].replay);
    assign port_urgent = port_arb_req[p].urgent ||
                         urged(port_arb_req[p].replay, port_arb_req[p].addr[BankWidth-1:0],
                               port_arb_req[p].trk, snoop_park_q, snoop_trk_q);
    assign head_urge   = req_valid[p] &&
                         urged(head_entry.req.replay, head_entry.req.addr[BankWidth-1:0],
                               head_entry.req.trk, snoop_park_q, snoop_trk_q);
    assign spare_urge  = spare_valid &&
                         urged(spare_entry.req.replay, spare_entry.req.addr[BankWidth-1:0],
                               spare_entry.req.trk, snoop_park_q, snoop_trk_q);
    assign aside_urge  = aside_valid &&
                         urged(aside_entry.req.replay, aside_entry.req.addr[BankWidth-1:0],
                               aside_entry.req.trk, snoop_park_q, snoop_trk_q);

    dh_arb_req #(
        .entry_t(port_entry_t)
    ) u_req (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (port_arb_req_valid[p]),
        .in_entry   (port_entry),
        .in_credit  (port_credit),
        .in_urgent  (port_urgent),
        .in_ready   (arb_port_req_ready[p]),
        .head_valid (req_valid[p]),
        .head_entry (head_entry),
        .head_credit(port_needs_credit[p]),
        .head_urgent(head_urgent),
        .head_permit(port_permit[p]),
        .head_take  (port_accept[p]),
        .stage_credit(port_stage_credit[p]),
        .spare_valid(spare_valid),
        .spare_entry(spare_entry),
        .aside_valid(aside_valid),
        .aside_entry(aside_entry),
        .head_urge  (head_urge),
        .spare_urge (spare_urge),
        .aside_urge (aside_urge)
    );

    assign req[p] = with_urgent(head_entry.req, head_urgent);
    assign req_wdata[p] = head_entry.wdata;
    assign req_wstrb[p] = head_entry.wstrb;
  end

  dh_arb_req #(
      .entry_t(pipe_op_t)
  ) u_flush (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (csr_arb_flush_op.valid),
      .in_entry   (csr_arb_flush_op),
      .in_credit  (1'b0),
      .in_urgent  (1'b0),
      .in_ready   (arb_csr_flush_ready),
      .head_valid (flush_valid),
      .head_entry (flush_q),
      // flush operations never take a credit and are never urgent
      /* verilator lint_off PINCONNECTEMPTY */
      .head_credit(),
      .head_urgent(),
      .head_permit(1'b0),
      .head_take  (flush_take),
      .stage_credit(),
      .spare_valid(),
      .spare_entry(),
      .aside_valid(),
      .aside_entry(),
      /* verilator lint_on PINCONNECTEMPTY */
      .head_urge  (1'b0),
      .spare_urge (1'b0),
      .aside_urge (1'b0)
  );

  always_comb begin
    flush_op       = flush_q;
    flush_op.valid = flush_valid;
  end

  // ===========================================================================
  // Partition settings
  // ===========================================================================
  // The partition map and way masks are CSRs, so they are registered here to
  // keep the configuration inputs out of the pick.
  part_idx_t                    port_part_q  [     NumPorts];
  logic      [NumWayGroups-1:0] part_groups_q[NumPartitions];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        port_part_q[p] <= '0;
      end
      for (int n = 0; n < NumPartitions; n++) begin
        part_groups_q[n] <= '1;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        port_part_q[p] <= (int'(csr_arb_port_part[p]) < NumPartitions) ? csr_arb_port_part[p] : '0;
      end
      for (int n = 0; n < NumPartitions; n++) begin
        part_groups_q[n] <= {
          |csr_arb_part_cfg[n].way_mask[NumWays-1:WaysPerGroup],
          |csr_arb_part_cfg[n].way_mask[WaysPerGroup-1:0]
        };
        if (csr_arb_part_cfg[n].way_mask == '0) begin
          part_groups_q[n] <= '1;
        end
      end
    end
  end

  // ===========================================================================
  // Per-port request decode
  // ===========================================================================
  logic       [   BankWidth-1:0] port_bank        [NumPorts];
  part_idx_t                     port_part        [NumPorts];
  logic       [NumWayGroups-1:0] port_groups      [NumPorts];
  logic       [    NumPorts-1:0] port_interlock;
  logic       [    NumPorts-1:0] port_has_deficit;
  logic                          hist_valid       [NumBanks] [InterlockDepth];
  line_addr_t                    hist_addr        [NumBanks] [InterlockDepth];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_bank[p]      = req[p].addr[BankWidth-1:0];
      port_part[p]      = port_part_q[p];
      port_groups[p]    = req[p].both_groups ? '1 : part_groups_q[PartSelWidth'(port_part[p])];
      port_interlock[p] = 1'b0;
      for (int k = 0; k < InterlockDepth; k++) begin
        port_interlock[p] = port_interlock[p] |
                            (hist_valid[port_bank[p]][k] &&
                             hist_addr[port_bank[p]][k] == req[p].addr);
      end
    end
  end

  // ===========================================================================
  // Credits
  // ===========================================================================
  localparam int unsigned WaitHold = 8;
  localparam int unsigned WaitHoldWidth = $clog2(WaitHold + 1);

  logic [     NumPorts-1:0] port_need;
  logic [     NumPorts-1:0] port_wait;
  logic [WaitHoldWidth-1:0] wait_hold_q     [NumPorts];
  logic [     NumPorts-1:0] port_take;
  logic [     NumPorts-1:0] port_credit_ok;
  logic [     NumPorts-1:0] port_hold;

  // A port waits while any entry of its stage needs a credit, so a replay
  // swapped ahead of its credit request keeps the port's place and share in
  // the credit order. It also waits for WaitHold cycles after its stage last
  // held a credit request, it presented one, or it reported one behind the
  // replays it presents. The hold covers the take of one request followed by
  // replays, and a port whose next credit request waits a few cycles for a
  // return slot, without tying the other ports to an engine that holds R.
  // The presented request and the report reach the wait only through the
  // hold counter, so the permit logic stays off the port inputs. Tracker-full
  // cycles count the stage and presented requests of the cycle itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        wait_hold_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (port_need[p] || port_arb_req[p].credit_wait) begin
          wait_hold_q[p] <= WaitHoldWidth'(WaitHold);
        end else if (wait_hold_q[p] != '0) begin
          wait_hold_q[p] <= wait_hold_q[p] - WaitHoldWidth'(1);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_need[p]      = port_stage_credit[p] ||
                          (port_arb_req_valid[p] &&
                           needs_credit(port_arb_req[p].kind, port_arb_req[p].replay));
      port_wait[p]      = port_stage_credit[p] || (wait_hold_q[p] != '0);
      port_take[p]      = port_accept[p] && port_needs_credit[p];
      port_credit_ok[p] = !port_needs_credit[p] || port_permit[p];
      port_hold[p]      = req_valid[p] && port_credit_ok[p];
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
  // Line order between ports
  // ===========================================================================
  // The bank pointer moves on while the interlock holds a port, so at the
  // release other ports could take the line again and again by weight. A new
  // write or atomic therefore waits while an older head of another port wants
  // the same line, can be picked, and has deficit or is kept. A head held
  // back by the interlock or by this order is kept until its pick. A kept
  // head that is owed, by its deficit or as due after a reload, goes ahead of
  // the other ports, oldest first. A head neither kept nor with deficit holds
  // nobody back, so an uncontended line still goes by weight.
  logic [NumPorts-1:0] head_new;
  logic [NumPorts-1:0] head_older_q[NumPorts];
  logic [NumPorts-1:0] port_yield;
  logic [NumPorts-1:0] port_line_write;
  logic [NumPorts-1:0] port_kept_q;
  logic [NumPorts-1:0] port_due;
  logic [NumPorts-1:0] port_owed;
  logic [NumPorts-1:0] port_front;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      head_new[p]        = !req_valid[p] || port_accept[p];
      port_line_write[p] = !req[p].replay &&
                           ((req[p].kind == OpWrite) || (req[p].kind == OpAtomic));
      port_owed[p]       = port_has_deficit[p] || port_due[p];
      port_front[p]      = port_kept_q[p] && port_line_write[p] && port_owed[p];
      port_yield[p]      = 1'b0;
      for (int q = 0; q < NumPorts; q++) begin
        port_yield[p] = port_yield[p] |
                        (head_older_q[p][q] && req_valid[q] && port_credit_ok[q] &&
                         (port_has_deficit[q] || port_kept_q[q]) && req[q].addr == req[p].addr);
      end
      port_yield[p] = port_yield[p] && port_line_write[p];
    end
  end

  // Head age, bit q of row p set while the head of port q is the older
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        head_older_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int q = 0; q < NumPorts; q++) begin
          if (head_new[q]) begin
            head_older_q[p][q] <= 1'b0;
          end else if (head_new[p]) begin
            head_older_q[p][q] <= 1'b1;
          end
        end
      end
    end
  end

  // Kept heads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_kept_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (head_new[p]) begin
          port_kept_q[p] <= 1'b0;
        end else if (port_line_write[p] && (port_interlock[p] || port_yield[p])) begin
          port_kept_q[p] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Lines of parked snoops
  // ===========================================================================
  // A snoop parked on a tracker is presented again only after the release,
  // and a new write to its line picked in between would interlock it once
  // more. Each snoop queue entry therefore keeps the line of its park until
  // the snoop is picked again, and new writes and atomics to that line wait.
  // Replays are never held, because the tracker that releases the snoop may
  // need them.
  logic       [SnoopQueueDepth-1:0] park_valid_q;
  line_addr_t                       park_addr_q  [SnoopQueueDepth];
  logic       [       NumPorts-1:0] port_parked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (arb_snp_ready[b]) begin
          park_valid_q[snp_arb_op[b].snp_idx] <= 1'b0;
        end
        if (tag_outcome_t3[b].valid && (tag_outcome_t3[b].src == SrcSnoop)) begin
          park_valid_q[tag_outcome_t3[b].snp_idx] <= (tag_outcome_t3[b].outcome == OutParkTrk);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (tag_outcome_t3[b].valid && (tag_outcome_t3[b].src == SrcSnoop)) begin
        park_addr_q[tag_outcome_t3[b].snp_idx] <= tag_outcome_t3[b].addr;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_parked[p] = 1'b0;
      for (int i = 0; i < SnoopQueueDepth; i++) begin
        port_parked[p] = port_parked[p] | (park_valid_q[i] && park_addr_q[i] == req[p].addr);
      end
      port_parked[p] = port_parked[p] && !req[p].replay &&
                       ((req[p].kind == OpWrite) || (req[p].kind == OpAtomic));
    end
  end

  // ===========================================================================
  // Weighted round-robin
  // ===========================================================================
  dh_arb_wrr #(
      .NumPorts(NumPorts)
  ) u_wrr (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_arb_port_weight(csr_arb_port_weight),
      .port_hold          (port_hold),
      .port_kept          (port_kept_q),
      .port_accept        (port_accept),
      .port_has_deficit   (port_has_deficit),
      .port_due           (port_due)
  );

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic                flush_ready_bank[NumBanks];
  logic [NumPorts-1:0] port_accept_bank[NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [NumPorts-1:0] port_present;
    logic                flush_present;

    always_comb begin
      for (int p = 0; p < NumPorts; p++) begin
        port_present[p] = req_valid[p] && !port_interlock[p] && !port_yield[p] &&
                          !port_parked[p] && port_bank[p] == BankWidth'(b);
      end
    end

    assign flush_present = flush_valid && flush_q.addr[BankWidth-1:0] == BankWidth'(b);

    dh_arb_bank #(
        .NumPorts      (NumPorts),
        .InterlockDepth(InterlockDepth)
    ) u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_req         (req),
        .port_wdata       (req_wdata),
        .port_wstrb       (req_wstrb),
        .port_present     (port_present),
        .port_groups      (port_groups),
        .port_part        (port_part),
        .port_credit_ok   (port_credit_ok),
        .port_needs_credit(port_needs_credit),
        .port_has_deficit (port_owed),
        .port_front       (port_front),
        .port_older       (head_older_q),
        .port_accept      (port_accept_bank[b]),
        .snp_op           (snp_arb_op[b]),
        .snp_ready        (arb_snp_ready[b]),
        .flush_op         (flush_op),
        .flush_present    (flush_present),
        .flush_ready      (flush_ready_bank[b]),
        .fill_req         (mshr_arb_fill_req[b]),
        .fill_group       (mshr_arb_fill_group[b]),
        .fill_grant       (arb_mshr_fill_grant[b]),
        .hist_valid       (hist_valid[b]),
        .hist_addr        (hist_addr[b]),
        .op_i             (arb_tag_op_i[b]),
        .wdata_i          (arb_data_wdata_i[b]),
        .wstrb_i          (arb_data_wstrb_i[b])
    );
  end

  always_comb begin
    flush_take  = 1'b0;
    port_accept = '0;
    for (int b = 0; b < NumBanks; b++) begin
      flush_take  = flush_take | flush_ready_bank[b];
      port_accept = port_accept | port_accept_bank[b];
    end
  end

endmodule

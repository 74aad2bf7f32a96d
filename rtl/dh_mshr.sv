// -----------------------------------------------------------------------------
// dh_mshr.sv : host request trackers, fill buffer and fill lane
// -----------------------------------------------------------------------------
module dh_mshr
  import dh_pkg::*;
  import dh_mshr_pkg::*;
#(
    parameter int unsigned NumTrackers   = DefaultTrackers,
    parameter int unsigned NumPorts      = DefaultPorts,
    // Partition indices arrive ready-made, so only the range check uses this
    parameter int unsigned NumPartitions = DefaultPartitions,
    parameter int unsigned CapacityKib   = DefaultCapacityKib
) (
    input  logic           clk,
    input  logic           rst_n,
    // lookup lane
    input  pipe_op_t       arb_tag_op_i          [   NumBanks],
    output trk_lookup_t    mshr_tag_lookup_t2    [   NumBanks],
    output trk_offer2_t    mshr_tag_offer        [   NumBanks],
    input  trk_alloc_t     tag_mshr_alloc_t3     [   NumBanks],
    input  outcome_t       tag_outcome_t3        [   NumBanks],
    // host receive
    input  trk_go_t        h2drx_mshr_go,
    input  trk_data_t      h2drx_mshr_data,
    input  line_data_t     h2drx_mshr_data_line,
    input  evict_rsp_t     h2drx_evict_rsp,
    output trk_status_t    mshr_h2drx_status     [NumTrackers],
    // merges
    input  trk_merge_t     tag_mshr_merge_t3     [   NumBanks],
    output trk_member_t    mshr_tag_member_t2    [   NumBanks],
    output merge_wake_t    mshr_port_merge_wake,
    input  merge_back_t    port_mshr_back        [   NumPorts],
    // host requests
    output logic           mshr_d2h_req_valid    [   NumBanks],
    output d2h_req_t       mshr_d2h_req          [   NumBanks],
    input  logic           d2h_mshr_req_ready    [   NumBanks],
    // fill lane
    output logic           mshr_arb_fill_req     [   NumBanks],
    output logic           mshr_arb_fill_group   [   NumBanks],
    input  logic           arb_mshr_fill_grant   [   NumBanks],
    output fill_write_t    mshr_data_fill_f2     [   NumBanks],
    output line_data_t     mshr_data_fill_line_f2[   NumBanks],
    output fill_state_t    mshr_tag_fill_f2      [   NumBanks],
    // ports
    output trk_wake_t      mshr_port_wake,
    output port_cpl_t      mshr_port_cpl,
    output line_data_t     mshr_port_cpl_line,
    input  port_credit_t   port_mshr_cpl_credit  [   NumPorts],
    // releases and credits
    output trk_release_t   mshr_rel_trk          [   NumBanks],
    output credit_return_t mshr_arb_credit       [ NumBanks+1],
    // write pulls
    input  pull_done_t     evict_mshr_pull_done,
    output pull_done_t     mshr_evict_pull_cancel,
    // status
    output logic           mshr_csr_trk_live     [NumTrackers],
    output logic           mshr_csr_flush_done
);

  localparam int unsigned ReleaseDepth = 8;
  localparam int unsigned RelCountWidth = unsigned'($clog2(ReleaseDepth + 1));
  localparam int unsigned NumFree = NumBanks + 1;
  localparam int unsigned RowWidth = unsigned'($clog2(NumTrackers));
  localparam int unsigned CountWidth = unsigned'($clog2(NumTrackers + 1));

  // ===========================================================================
  // Parameter range
  // ===========================================================================
  if (NumTrackers < MinTrackers || NumTrackers > MaxTrackers || NumPorts > MaxPorts ||
      NumPartitions > MaxPartitions) begin : g_size_error
    $error("dh_mshr: parameter out of range");
  end

  // ===========================================================================
  // Tracker table
  // ===========================================================================
  trk_entry_t                       table_entry      [NumTrackers];
  logic           [NumTrackers-1:0] table_addr_live;
  logic           [NumTrackers-1:0] table_go_seen;
  go_state_e                        table_go_state   [NumTrackers];
  trk_done_t                        table_done       [          3];
  trk_free_t                        table_replay_free[   NumBanks];
  logic           [NumTrackers-1:0] trk_live;
  trk_f2_result_t                   fill_table_f2;
  logic           [NumTrackers-1:0] table_merge_open;
  logic           [NumTrackers-1:0] table_replay;
  logic           [NumTrackers-1:0] table_woken;
  logic           [NumTrackers-1:0] table_snoop;
  logic           [   NumPorts-1:0] table_merged     [NumTrackers];
  logic           [NumTrackers-1:0] table_has_merged;
  logic           [NumTrackers-1:0] table_parked_fill;
  logic           [NumTrackers-1:0] table_wake_pending;
  logic           [NumTrackers-1:0] table_reserve;
  logic           [NumTrackers-1:0] table_reserved;
  logic           [NumTrackers-1:0] table_primary_back;
  trk_settle_t                      table_settle     [  NumSettle];
  logic                             table_wake_pop;
  merge_wake_entry_t                table_wake_head;
  trk_free_t                        fill_free_f2;
  credit_return_t                   fill_credit_s0;

  dh_mshr_table #(
      .NumTrackers(NumTrackers),
      .NumPorts   (NumPorts)
  ) u_table (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tag_mshr_alloc_t3     (tag_mshr_alloc_t3),
      .h2drx_mshr_go         (h2drx_mshr_go),
      .h2drx_mshr_data       (h2drx_mshr_data),
      .h2drx_evict_rsp       (h2drx_evict_rsp),
      .evict_mshr_pull_done  (evict_mshr_pull_done),
      .tag_outcome_t3        (tag_outcome_t3),
      .mshr_tag_lookup_t2    (mshr_tag_lookup_t2),
      .mshr_tag_member_t2    (mshr_tag_member_t2),
      .fill_table_f2         (fill_table_f2),
      .tag_mshr_merge_t3     (tag_mshr_merge_t3),
      .port_mshr_back        (port_mshr_back),
      .table_entry           (table_entry),
      .table_addr_live       (table_addr_live),
      .table_go_seen         (table_go_seen),
      .table_go_state        (table_go_state),
      .table_done            (table_done),
      .table_replay_free     (table_replay_free),
      .mshr_h2drx_status     (mshr_h2drx_status),
      .mshr_csr_trk_live     (trk_live),
      .mshr_evict_pull_cancel(mshr_evict_pull_cancel),
      .table_merge_open      (table_merge_open),
      .table_replay          (table_replay),
      .table_woken           (table_woken),
      .table_snoop           (table_snoop),
      .table_merged          (table_merged),
      .table_has_merged      (table_has_merged),
      .table_parked_fill     (table_parked_fill),
      .table_wake_pending    (table_wake_pending),
      .table_reserve         (table_reserve),
      .table_reserved        (table_reserved),
      .table_primary_back    (table_primary_back),
      .table_settle          (table_settle),
      .table_wake_pop        (table_wake_pop),
      .table_wake_head       (table_wake_head),
      .mshr_port_merge_wake  (mshr_port_merge_wake)
  );

  always_comb begin
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      mshr_csr_trk_live[t] = trk_live[t];
    end
  end

  // ===========================================================================
  // T4 copies of the replay frees and settles
  // ===========================================================================
  // Replay frees come from the T3 outcome, and settles from the T3 outcome, a
  // back or the merge wake head, each through a tracker-wide row select. That
  // leaves no time for the lane packing of the ring and the completion queue,
  // so both take one more cycle. The replay credit and release follow the free
  // so that a credit never arrives ahead of its tracker.
  trk_free_t   replay_free_t4_q[NumBanks];
  trk_settle_t settle_t4_q     [NumSettle];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        replay_free_t4_q[b] <= '0;
      end
      for (int unsigned k = 0; k < NumSettle; k++) begin
        settle_t4_q[k] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        replay_free_t4_q[b].valid <= table_replay_free[b].valid;
        if (table_replay_free[b].valid) begin
          replay_free_t4_q[b].trk       <= table_replay_free[b].trk;
          replay_free_t4_q[b].addr      <= table_replay_free[b].addr;
          replay_free_t4_q[b].broadcast <= table_replay_free[b].broadcast;
          replay_free_t4_q[b].credit    <= table_replay_free[b].credit;
          replay_free_t4_q[b].part      <= table_replay_free[b].part;
        end
      end
      for (int unsigned k = 0; k < NumSettle; k++) begin
        settle_t4_q[k].valid <= table_settle[k].valid;
        if (table_settle[k].valid) begin
          settle_t4_q[k].trk     <= table_settle[k].trk;
          settle_t4_q[k].bank    <= table_settle[k].bank;
          settle_t4_q[k].reserve <= table_settle[k].reserve;
        end
      end
    end
  end

  // ===========================================================================
  // Address search
  // ===========================================================================
  line_addr_t table_addr[NumTrackers];
  trk_kind_e  table_kind[NumTrackers];
  port_idx_t  table_port[NumTrackers];
  part_idx_t  table_part[NumTrackers];

  always_comb begin
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      table_addr[t] = table_entry[t].addr;
      table_kind[t] = table_entry[t].kind;
      table_port[t] = table_entry[t].port;
      table_part[t] = table_entry[t].part;
    end
  end

  // Table edits of this cycle for the search register
  localparam int unsigned NumRelease = NumBanks + 1;
  localparam int unsigned NumClose = 3 + NumSettle;

  logic     [NumRelease-1:0] edit_release;
  trk_idx_t                  edit_release_trk[NumRelease];
  logic     [  NumClose-1:0] edit_close;
  trk_idx_t                  edit_close_trk  [  NumClose];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      edit_release[b]     = table_replay_free[b].valid;
      edit_release_trk[b] = table_replay_free[b].trk;
    end
    edit_release[NumBanks]     = fill_table_f2.valid && fill_table_f2.free;
    edit_release_trk[NumBanks] = fill_table_f2.trk;
    for (int unsigned k = 0; k < 3; k++) begin
      edit_close[k]     = table_done[k].valid;
      edit_close_trk[k] = table_done[k].trk;
    end
    // The read primary of a reserve settle keeps its tracker for its replay
    for (int unsigned k = 0; k < NumSettle; k++) begin
      edit_close[3+k]     = table_settle[k].valid && !table_settle[k].reserve;
      edit_close_trk[3+k] = table_settle[k].trk;
    end
  end

  dh_mshr_cam #(
      .NumTrackers(NumTrackers),
      .NumPorts   (NumPorts),
      .NumRelease (NumRelease),
      .NumClose   (NumClose)
  ) u_cam (
      .clk               (clk),
      .rst_n             (rst_n),
      .arb_tag_op_i      (arb_tag_op_i),
      .tag_mshr_alloc_t3 (tag_mshr_alloc_t3),
      .tag_mshr_merge_t3 (tag_mshr_merge_t3),
      .tag_outcome_t3    (tag_outcome_t3),
      .table_addr        (table_addr),
      .table_addr_live   (table_addr_live),
      .table_kind        (table_kind),
      .table_go_seen     (table_go_seen),
      .table_go_state    (table_go_state),
      .h2drx_mshr_go     (h2drx_mshr_go),
      .table_port        (table_port),
      .table_part        (table_part),
      .table_merge_open  (table_merge_open),
      .table_replay      (table_replay),
      .table_reserve     (table_reserve),
      .table_woken       (table_woken),
      .table_snoop       (table_snoop),
      .table_merged      (table_merged),
      .edit_release      (edit_release),
      .edit_release_trk  (edit_release_trk),
      .edit_close        (edit_close),
      .edit_close_trk    (edit_close_trk),
      .edit_wake         (table_wake_pop),
      .edit_wake_entry   (table_wake_head),
      .mshr_tag_lookup_t2(mshr_tag_lookup_t2),
      .mshr_tag_member_t2(mshr_tag_member_t2)
  );

  // ===========================================================================
  // Free list
  // ===========================================================================
  logic     [NumBanks-1:0] take_valid;
  trk_idx_t                take_trk    [NumBanks];
  logic     [NumBanks-1:0] op_valid_i;
  logic     [NumBanks-1:0] op_credit_i;
  logic     [ NumFree-1:0] free_valid;
  trk_idx_t                free_trk    [NumFree];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      // A re-issue keeps its own tracker and matches no offer slot
      take_valid[b]  = tag_mshr_alloc_t3[b].valid;
      take_trk[b]    = tag_mshr_alloc_t3[b].trk;
      op_valid_i[b]  = arb_tag_op_i[b].valid;
      op_credit_i[b] = arb_tag_op_i[b].valid && arb_tag_op_i[b].credit;
      free_valid[b]  = replay_free_t4_q[b].valid;
      free_trk[b]    = replay_free_t4_q[b].trk;
    end
    free_valid[NumBanks] = fill_free_f2.valid;
    free_trk[NumBanks]   = fill_free_f2.trk;
  end

  dh_mshr_freelist #(
      .NumTrackers(NumTrackers),
      .NumFree    (NumFree)
  ) u_freelist (
      .clk           (clk),
      .rst_n         (rst_n),
      .take_valid    (take_valid),
      .take_trk      (take_trk),
      .op_valid_i    (op_valid_i),
      .op_credit_i   (op_credit_i),
      .free_valid    (free_valid),
      .free_trk      (free_trk),
      .mshr_tag_offer(mshr_tag_offer)
  );

  // ===========================================================================
  // Host request queues, in allocation order
  // ===========================================================================
  // Each queue sits in a RAM with a registered read, so its head is kept in
  // a register. An empty queue presents the T3 record as its head, so a
  // request leaves one cycle after its allocation, and a pop reads the next
  // entry one cycle ahead.
  localparam int unsigned RequestWidth = $bits(request_entry_t);
  localparam logic [RowWidth-1:0] LastRow = RowWidth'(NumTrackers - 1);

  function automatic logic [RowWidth-1:0] row_next(logic [RowWidth-1:0] row);
    return (row == LastRow) ? '0 : row + 1'b1;
  endfunction

  // The queues are as deep as the tracker count; fullness is for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumBanks-1:0] request_full;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < NumBanks; b++) begin : g_request
    logic           [    RowWidth-1:0] read_ptr_q;
    logic           [    RowWidth-1:0] write_ptr_q;
    logic           [  CountWidth-1:0] count_q;
    logic                              push;
    logic                              pop;
    logic                              empty;
    logic                              read_next;
    logic                              from_ram_q;
    request_entry_t                    push_entry;
    request_entry_t                    stored;
    request_entry_t                    head;
    request_entry_t                    head_q;
    logic           [RequestWidth-1:0] ram_rdata;
    cqid_fields_t                      cqid;

    assign push            = tag_mshr_alloc_t3[b].valid;
    assign push_entry.trk  = tag_mshr_alloc_t3[b].trk;
    assign push_entry.kind = tag_mshr_alloc_t3[b].kind;
    assign push_entry.addr = tag_mshr_alloc_t3[b].addr;
    assign empty           = count_q == '0;
    assign pop             = d2h_mshr_req_ready[b] && (!empty || push);
    assign read_next       = pop && count_q > CountWidth'(1);
    assign stored          = from_ram_q ? request_entry_t'(ram_rdata) : head_q;
    assign head            = empty ? push_entry : stored;

    dh_ram_1r1w #(
        .Depth(NumTrackers),
        .Width(RequestWidth)
    ) u_request_ram (
        .clk  (clk),
        .re   (read_next),
        .raddr(row_next(read_ptr_q)),
        .rdata(ram_rdata),
        .we   (push),
        .waddr(write_ptr_q),
        .wdata(push_entry),
        .wmask({RequestWidth{1'b1}})
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q  <= '0;
        write_ptr_q <= '0;
        count_q     <= '0;
        from_ram_q  <= 1'b0;
      end else begin
        if (push) begin
          write_ptr_q <= row_next(write_ptr_q);
        end
        if (pop) begin
          read_ptr_q <= row_next(read_ptr_q);
        end
        count_q    <= count_q + CountWidth'(push) - CountWidth'(pop);
        from_ram_q <= read_next;
      end
    end

    // Head register
    always_ff @(posedge clk) begin
      if (push && (empty || (pop && count_q == CountWidth'(1)))) begin
        head_q <= push_entry;
      end else if (!pop) begin
        head_q <= stored;
      end
    end

    assign request_full[b]  = count_q == CountWidth'(NumTrackers);

    assign cqid.kind  = CqidTracker;
    assign cqid.index = (CqidWidth - 1)'(head.trk);

    assign mshr_d2h_req_valid[b]  = !empty || push;
    assign mshr_d2h_req[b].opcode = trk_opcode(head.kind);
    assign mshr_d2h_req[b].cqid   = cqid;
    assign mshr_d2h_req[b].addr   = head.addr;
  end

  // ===========================================================================
  // Fill lane
  // ===========================================================================
  logic [     RowWidth-1:0] fill_f1_row;
  logic [RelCountWidth-1:0] release_count[NumBanks];

  dh_mshr_fill #(
      .NumTrackers  (NumTrackers),
      .NumPorts     (NumPorts),
      .CapacityKib  (CapacityKib),
      .RelCountWidth(RelCountWidth)
  ) u_fill (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tag_mshr_alloc_t3     (tag_mshr_alloc_t3),
      .table_done            (table_done),
      .table_settle          (settle_t4_q),
      .table_has_merged      (table_has_merged),
      .table_parked_fill     (table_parked_fill),
      .table_wake_pending    (table_wake_pending),
      .table_reserved        (table_reserved),
      .table_primary_back    (table_primary_back),
      .table_snoop           (table_snoop),
      .tag_outcome_t3        (tag_outcome_t3),
      .table_entry           (table_entry),
      .mshr_arb_fill_req     (mshr_arb_fill_req),
      .mshr_arb_fill_group   (mshr_arb_fill_group),
      .arb_mshr_fill_grant   (arb_mshr_fill_grant),
      .h2drx_mshr_data       (h2drx_mshr_data),
      .h2drx_mshr_data_line  (h2drx_mshr_data_line),
      .fill_f1_row           (fill_f1_row),
      .fill_f1_go_state      (table_go_state[fill_f1_row]),
      .release_count         (release_count),
      .mshr_data_fill_f2     (mshr_data_fill_f2),
      .mshr_data_fill_line_f2(mshr_data_fill_line_f2),
      .mshr_tag_fill_f2      (mshr_tag_fill_f2),
      .mshr_port_cpl         (mshr_port_cpl),
      .mshr_port_cpl_line    (mshr_port_cpl_line),
      .port_mshr_cpl_credit  (port_mshr_cpl_credit),
      .mshr_port_wake        (mshr_port_wake),
      .fill_table_f2         (fill_table_f2),
      .fill_free_f2          (fill_free_f2),
      .fill_credit_s0        (fill_credit_s0),
      .mshr_csr_flush_done   (mshr_csr_flush_done)
  );

  // ===========================================================================
  // Releases and credits
  // ===========================================================================
  dh_mshr_release #(
      .QueueDepth   (ReleaseDepth),
      .RelCountWidth(RelCountWidth)
  ) u_release (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_replay_free(replay_free_t4_q),
      .fill_free_f2     (fill_free_f2),
      .fill_credit_s0   (fill_credit_s0),
      .mshr_rel_trk     (mshr_rel_trk),
      .mshr_arb_credit  (mshr_arb_credit),
      .release_count    (release_count)
  );

endmodule

// -----------------------------------------------------------------------------
// dh_mshr_fill.sv : fill and completion queues, fill lane to F2
// -----------------------------------------------------------------------------
module dh_mshr_fill
  import dh_pkg::*;
  import dh_mshr_pkg::*;
#(
    parameter int unsigned NumTrackers   = DefaultTrackers,
    parameter int unsigned NumPorts      = DefaultPorts,
    parameter int unsigned CapacityKib   = DefaultCapacityKib,
    parameter int unsigned RelCountWidth = 4,
    parameter int unsigned RamAddrWidth  = unsigned'($clog2(NumTrackers))
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  trk_alloc_t                         tag_mshr_alloc_t3     [NumBanks],
    input  trk_done_t                          table_done            [       3],
    input  trk_settle_t                        table_settle          [NumSettle],
    input  logic           [  NumTrackers-1:0] table_has_merged,
    input  logic           [  NumTrackers-1:0] table_parked_fill,
    input  logic           [  NumTrackers-1:0] table_wake_pending,
    input  logic           [  NumTrackers-1:0] table_reserved,
    input  logic           [  NumTrackers-1:0] table_primary_back,
    input  logic           [  NumTrackers-1:0] table_snoop,
    input  outcome_t                           tag_outcome_t3        [NumBanks],
    input  trk_entry_t                         table_entry           [NumTrackers],
    output logic                               mshr_arb_fill_req     [NumBanks],
    output logic                               mshr_arb_fill_group   [NumBanks],
    input  logic                               arb_mshr_fill_grant   [NumBanks],
    input  trk_data_t                          h2drx_mshr_data,
    input  line_data_t                         h2drx_mshr_data_line,
    output logic           [ RamAddrWidth-1:0] fill_f1_row,
    input  go_state_e                          fill_f1_go_state,
    input  logic           [RelCountWidth-1:0] release_count         [NumBanks],
    output fill_write_t                        mshr_data_fill_f2     [NumBanks],
    output line_data_t                         mshr_data_fill_line_f2[NumBanks],
    output fill_state_t                        mshr_tag_fill_f2      [NumBanks],
    output port_cpl_t                          mshr_port_cpl,
    output line_data_t                         mshr_port_cpl_line,
    input  port_credit_t                       port_mshr_cpl_credit  [NumPorts],
    output trk_wake_t                          mshr_port_wake,
    output trk_f2_result_t                     fill_table_f2,
    output trk_free_t                          fill_free_f2,
    output credit_return_t                     fill_credit_s0,
    output logic                               mshr_csr_flush_done
);

  localparam int unsigned SetWidth = unsigned'($clog2(sets_per_bank(CapacityKib)));
  localparam int unsigned QueueCount = unsigned'($clog2(NumTrackers + 1));
  localparam int unsigned FillEntryWidth = TrkIdxWidth + 2 + PartIdxWidth;
  localparam int unsigned MiscEntryWidth = TrkIdxWidth + BankWidth + 1;
  localparam int unsigned MiscPush = 3 + NumSettle;
  localparam int unsigned FieldsWidth = $bits(fill_fields_t);

  // A bank whose release queue holds more than this is not admitted, which
  // leaves room for the four lane stages and the replay releases.
  localparam logic [RelCountWidth-1:0] ReleaseLimit = RelCountWidth'(2'd3);

  // The fill queues give way once the completion queue has waited this long
  localparam int unsigned MiscWaitLimit = 3;
  localparam int unsigned MiscWaitWidth = unsigned'($clog2(MiscWaitLimit + 1));

  typedef struct packed {
    trk_idx_t  trk;
    logic      group;
    logic      early_credit;
    part_idx_t part;
  } fill_entry_t;

  typedef struct packed {
    trk_idx_t             trk;
    logic [BankWidth-1:0] bank;
    logic                 settle;
  } misc_entry_t;

  typedef struct packed {
    logic                 valid;
    trk_idx_t             trk;
    logic [BankWidth-1:0] bank;
    logic                 group;
  } urgent_entry_t;

  typedef struct packed {
    logic                 valid;
    trk_idx_t             trk;
    logic [BankWidth-1:0] bank;
    logic                 early_credit;
    logic                 late_credit;
    logic                 settle;
  } stage_t;

  typedef struct packed {
    logic                 valid;
    trk_idx_t             trk;
    logic [BankWidth-1:0] bank;
    logic                 ram_write;
    logic                 tag_update;
    logic                 pending_only;
    mesi_e                tag_state;
    logic                 keep;
    logic                 kept;
    logic                 serve_read;
    logic                 replay;
    set_idx_t             set;
    way_idx_t             way;
    logic                 wake_fill;
    logic                 cpl_valid;
    logic                 slot_need;
    axi_resp_e            resp;
    logic                 has_data;
    port_idx_t            port;
    port_slot_t           slot;
    logic                 flush;
    logic                 broadcast;
    logic                 credit;
    part_idx_t            part;
    line_addr_t           addr;
    logic                 hold;
    logic                 served;
    logic                 wake_merged;
    logic                 wake_primary;
    logic                 wait_wake;
    logic                 urgent;
  } f2_info_t;

  // ===========================================================================
  // Bank fill queues, in completion order
  // ===========================================================================
  logic [               1:0] fill_push      [NumBanks];
  logic [FillEntryWidth-1:0] fill_push_data [NumBanks] [2];
  logic [FillEntryWidth-1:0] fill_head_raw  [NumBanks];
  logic [FillEntryWidth-1:0] fill_second_raw[NumBanks];
  logic [      NumBanks-1:0] fill_pop;
  logic [    QueueCount-1:0] fill_count     [NumBanks];
  logic [      NumBanks-1:0] fill_empty;

  for (genvar y = 0; y < NumBanks; y++) begin : g_fill_queue
    localparam logic [BankWidth-1:0] ThisBank = BankWidth'(unsigned'(y));

    always_comb begin
      for (int unsigned k = 0; k < 2; k++) begin
        fill_entry_t entry;
        entry.trk = table_done[k].trk;
        entry.group = table_done[k].group;
        entry.early_credit = table_done[k].early_credit;
        entry.part = table_done[k].part;
        fill_push[y][k]      = table_done[k].valid && table_done[k].fill &&
                               table_done[k].bank == ThisBank;
        fill_push_data[y][k] = entry;
      end
    end

    dh_mshr_queue #(
        .Depth  (NumTrackers),
        .Width  (FillEntryWidth),
        .NumPush(2)
    ) u_fill_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .push       (fill_push[y]),
        .push_data  (fill_push_data[y]),
        .pop        (fill_pop[y]),
        .pop_data   (fill_head_raw[y]),
        .second_data(fill_second_raw[y]),
        .empty      (fill_empty[y]),
        .count      (fill_count[y])
    );
  end

  // ===========================================================================
  // Fill queue slots
  // ===========================================================================
  // Every tracker records the bank and slot of its entry. An entry whose slot
  // is no longer its tracker's record belongs to an earlier use of the index,
  // which went ahead through the urgent entry, and is dropped at its grant.
  logic [RamAddrWidth-1:0] fill_write_slot_q[NumBanks];
  logic [RamAddrWidth-1:0] fill_read_slot_q [NumBanks];
  logic [RamAddrWidth-1:0] fill_push_slot   [NumBanks] [2];
  logic [RamAddrWidth-1:0] trk_slot_q       [NumTrackers];
  logic [   BankWidth-1:0] trk_bank_q       [NumTrackers];
  logic [ NumTrackers-1:0] trk_push;

  function automatic logic [RamAddrWidth-1:0] slot_add(logic [RamAddrWidth-1:0] slot,
                                                       logic [1:0] offset);
    logic [RamAddrWidth+1:0] sum;
    sum = (RamAddrWidth + 2)'(slot) + (RamAddrWidth + 2)'(offset);
    if (sum >= (RamAddrWidth + 2)'(NumTrackers)) begin
      sum = sum - (RamAddrWidth + 2)'(NumTrackers);
    end
    return sum[RamAddrWidth-1:0];
  endfunction

  always_comb begin
    for (int unsigned y = 0; y < NumBanks; y++) begin
      fill_push_slot[y][0] = fill_write_slot_q[y];
      fill_push_slot[y][1] = slot_add(fill_write_slot_q[y], 2'(fill_push[y][0]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned y = 0; y < NumBanks; y++) begin
        fill_write_slot_q[y] <= '0;
        fill_read_slot_q[y]  <= '0;
      end
    end else begin
      for (int unsigned y = 0; y < NumBanks; y++) begin
        fill_write_slot_q[y] <= slot_add(
            fill_write_slot_q[y], 2'(fill_push[y][0]) + 2'(fill_push[y][1])
        );
        if (fill_pop[y] && !fill_empty[y]) begin
          fill_read_slot_q[y] <= slot_add(fill_read_slot_q[y], 2'd1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      trk_push[t] = 1'b0;
      for (int unsigned k = 0; k < 2; k++) begin
        trk_push[t] = trk_push[t] || (table_done[k].valid && table_done[k].fill &&
                                      table_done[k].trk == TrkIdxWidth'(t));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (table_done[k].valid && table_done[k].fill && table_done[k].trk == TrkIdxWidth'(t)) begin
          trk_slot_q[t] <= fill_push_slot[table_done[k].bank][k];
          trk_bank_q[t] <= table_done[k].bank;
        end
      end
    end
  end

  // ===========================================================================
  // Completions without a data RAM write
  // ===========================================================================
  logic        [      MiscPush-1:0] misc_push;
  logic        [MiscEntryWidth-1:0] misc_push_data  [MiscPush];
  logic        [MiscEntryWidth-1:0] misc_head_raw;
  misc_entry_t                      misc_head;
  logic                             misc_pop;
  logic                             misc_empty;
  // The completion queue holds every tracker at most once and is read at the head
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [MiscEntryWidth-1:0] misc_second_raw;
  logic        [    QueueCount-1:0] misc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Completions reach the queue a cycle after GO, data or pull-done, because
  // the decision reads the tracker row named by the host input.
  logic        [2:0] misc_done_valid_q;
  misc_entry_t       misc_done_entry_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misc_done_valid_q <= '0;
      for (int unsigned k = 0; k < 3; k++) begin
        misc_done_entry_q[k] <= '0;
      end
    end else begin
      for (int unsigned k = 0; k < 3; k++) begin
        misc_done_valid_q[k] <= table_done[k].valid && !table_done[k].fill;
        if (table_done[k].valid && !table_done[k].fill) begin
          misc_done_entry_q[k].trk    <= table_done[k].trk;
          misc_done_entry_q[k].bank   <= table_done[k].bank;
          misc_done_entry_q[k].settle <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < 3; k++) begin
      misc_push[k]      = misc_done_valid_q[k];
      misc_push_data[k] = misc_done_entry_q[k];
    end
    for (int unsigned k = 0; k < NumSettle; k++) begin
      misc_entry_t entry;
      entry.trk             = table_settle[k].trk;
      entry.bank            = table_settle[k].bank;
      entry.settle          = 1'b1;
      misc_push[3+k]      = table_settle[k].valid;
      misc_push_data[3+k] = entry;
    end
  end

  dh_mshr_queue #(
      .Depth  (NumTrackers),
      .Width  (MiscEntryWidth),
      .NumPush(MiscPush)
  ) u_misc_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (misc_push),
      .push_data  (misc_push_data),
      .pop        (misc_pop),
      .pop_data   (misc_head_raw),
      .empty      (misc_empty),
      .second_data(misc_second_raw),
      .count      (misc_count)
  );

  assign misc_head = misc_entry_t'(misc_head_raw);

  // ===========================================================================
  // Fill request to the arbiter
  // ===========================================================================
  // One fill is presented per cycle because the fill buffer has one read port.
  // The bank rotates every cycle so that a bank whose way group is busy does
  // not hold the others.
  logic                        fill_req_valid_q;
  logic        [BankWidth-1:0] fill_bank_q;
  logic                        fill_group_q;
  logic        [BankWidth-1:0] fill_rr_q;
  logic        [MiscWaitWidth-1:0] misc_wait_q;
  logic                        fill_take;
  logic                        misc_take;
  logic                        misc_starved;
  logic        [ NumBanks-1:0] fill_eligible;
  fill_entry_t                 fill_next_head   [NumBanks];
  logic                        fill_req_valid_d;
  logic        [BankWidth-1:0] fill_bank_d;
  stage_t                      s1_q;
  stage_t                      f1_q;
  urgent_entry_t               urgent_q;
  logic                        urgent_request_q;
  logic                        urgent_take;

  // The urgent entry takes the request slot, so the queue pick is not presented
  assign fill_take    = fill_req_valid_q && !urgent_request_q && arb_mshr_fill_grant[fill_bank_q];
  assign urgent_take  = urgent_request_q && arb_mshr_fill_grant[urgent_q.bank];
  assign misc_starved = misc_wait_q == MiscWaitWidth'(MiscWaitLimit);

  always_comb begin
    for (int unsigned y = 0; y < NumBanks; y++) begin
      logic              popped;
      logic        [1:0] pushes;
      fill_entry_t       first_push;
      popped = fill_take && fill_bank_q == BankWidth'(y);
      pushes = 2'(fill_push[y][0]) + 2'(fill_push[y][1]);
      first_push = fill_push[y][0] ? fill_entry_t'(fill_push_data[y][0]) :
                                     fill_entry_t'(fill_push_data[y][1]);
      fill_pop[y] = popped;
      if (popped) begin
        fill_next_head[y] = (fill_count[y] >= QueueCount'(2'd2)) ?
                            fill_entry_t'(fill_second_raw[y]) : first_push;
      end else begin
        fill_next_head[y] = !fill_empty[y] ? fill_entry_t'(fill_head_raw[y]) : first_push;
      end
      // An early credit may not meet the F2 credit of a completion on the one lane
      fill_eligible[y] = (QueueCount'(pushes) + fill_count[y] > QueueCount'(popped)) &&
                         release_count[y] <= ReleaseLimit && !misc_starved &&
                         !(f1_q.valid && f1_q.late_credit && fill_next_head[y].early_credit);
    end
  end

  always_comb begin
    fill_req_valid_d = 1'b0;
    fill_bank_d      = fill_rr_q;
    for (int unsigned i = 0; i < NumBanks; i++) begin
      logic [BankWidth-1:0] bank;
      bank = fill_rr_q + BankWidth'(i);
      if (!fill_req_valid_d && fill_eligible[bank]) begin
        fill_req_valid_d = 1'b1;
        fill_bank_d      = bank;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_req_valid_q <= 1'b0;
      fill_bank_q      <= '0;
      fill_group_q     <= 1'b0;
      fill_rr_q        <= '0;
      misc_wait_q      <= '0;
    end else begin
      fill_req_valid_q <= fill_req_valid_d;
      fill_bank_q      <= fill_bank_d;
      fill_group_q     <= fill_next_head[fill_bank_d].group;
      if (fill_req_valid_d) begin
        fill_rr_q <= fill_bank_d + 1'b1;
      end
      if (misc_take || misc_empty) begin
        misc_wait_q <= '0;
      end else if (!misc_starved) begin
        misc_wait_q <= misc_wait_q + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      mshr_arb_fill_req[b]   = urgent_request_q ? urgent_q.bank == BankWidth'(b) :
                                                  fill_req_valid_q && fill_bank_q == BankWidth'(b);
      mshr_arb_fill_group[b] = urgent_request_q ? urgent_q.group : fill_group_q;
    end
  end

  // ===========================================================================
  // S0 pick, S1 fill buffer read, F1 decode
  // ===========================================================================
  stage_t                         s0;
  line_data_t                     f1_line;
  logic       [  NumTrackers-1:0] skip_q;
  logic                           head_current;
  logic                           head_skip;

  assign misc_take = !fill_take && !urgent_take && !misc_empty &&
                     release_count[misc_head.bank] <= ReleaseLimit;
  assign misc_pop  = misc_take;

  // The head's way group went out with the request
  /* verilator lint_off UNUSEDSIGNAL */
  fill_entry_t fill_head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fill_head = fill_entry_t'(fill_head_raw[fill_bank_q]);

  // A queue entry whose tracker went ahead through the urgent entry, in this
  // use of the index or an earlier one, is popped at its grant and goes no
  // further
  assign head_current = trk_bank_q[fill_head.trk[RamAddrWidth-1:0]] == fill_bank_q &&
                        trk_slot_q[fill_head.trk[RamAddrWidth-1:0]] == fill_read_slot_q[fill_bank_q];
  assign head_skip    = skip_q[fill_head.trk[RamAddrWidth-1:0]] || !head_current;

  always_comb begin
    s0.valid             = (fill_take && !head_skip) || urgent_take || misc_take;
    s0.trk               = urgent_take ? urgent_q.trk : fill_take ? fill_head.trk : misc_head.trk;
    s0.bank              = urgent_take ? urgent_q.bank : fill_take ? fill_bank_q : misc_head.bank;
    // A read primary with merged requests keeps its tracker past F2
    s0.early_credit      = fill_take && !head_skip && fill_head.early_credit &&
                           !table_has_merged[fill_head.trk[RamAddrWidth-1:0]];
    // A read primary that kept its credit for its members frees at F2 when a
    // snoop parks on it by F1
    s0.late_credit       = !fill_take || (fill_head.early_credit && !s0.early_credit);
    s0.settle            = !fill_take && !urgent_take && misc_head.settle;

    fill_credit_s0.valid = s0.early_credit;
    fill_credit_s0.part  = fill_head.part;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
      f1_q <= '0;
    end else begin
      s1_q <= s0;
      f1_q <= s1_q;
    end
  end

  dh_ram_1r1w #(
      .Depth(NumTrackers),
      .Width(LineWidth)
  ) u_fill_buffer (
      .clk  (clk),
      .re   (s1_q.valid),
      .raddr(s1_q.trk[RamAddrWidth-1:0]),
      .rdata(f1_line),
      .we   (h2drx_mshr_data.valid),
      .waddr(h2drx_mshr_data.trk[RamAddrWidth-1:0]),
      .wdata(h2drx_mshr_data_line),
      .wmask({LineWidth{1'b1}})
  );

  // ===========================================================================
  // Tracker fields, one RAM per bank
  // ===========================================================================
  // Only the fill lane reads these fields by index, so they are copied at
  // allocation into a RAM of the allocating bank and read at S1.
  logic [FieldsWidth-1:0] fields_rdata[NumBanks];
  fill_fields_t           fill_f1_entry;

  for (genvar y = 0; y < NumBanks; y++) begin : g_fields
    localparam logic [BankWidth-1:0] ThisBank = BankWidth'(unsigned'(y));

    fill_fields_t alloc_fields;

    assign alloc_fields.kind         = tag_mshr_alloc_t3[y].kind;
    assign alloc_fields.addr         = tag_mshr_alloc_t3[y].addr;
    assign alloc_fields.way          = tag_mshr_alloc_t3[y].way;
    assign alloc_fields.cacheable    = tag_mshr_alloc_t3[y].cacheable;
    assign alloc_fields.primary_kind = tag_mshr_alloc_t3[y].primary_kind;
    assign alloc_fields.port         = tag_mshr_alloc_t3[y].port;
    assign alloc_fields.slot         = tag_mshr_alloc_t3[y].slot;
    assign alloc_fields.part         = tag_mshr_alloc_t3[y].part;

    dh_ram_1r1w #(
        .Depth(NumTrackers),
        .Width(FieldsWidth)
    ) u_fields (
        .clk  (clk),
        .re   (s1_q.valid && s1_q.bank == ThisBank),
        .raddr(s1_q.trk[RamAddrWidth-1:0]),
        .rdata(fields_rdata[y]),
        .we   (tag_mshr_alloc_t3[y].valid),
        .waddr(tag_mshr_alloc_t3[y].trk[RamAddrWidth-1:0]),
        .wdata(alloc_fields),
        .wmask({FieldsWidth{1'b1}})
    );
  end

  assign fill_f1_entry = fill_fields_t'(fields_rdata[f1_q.bank]);
  assign fill_f1_row   = f1_q.trk[RamAddrWidth-1:0];

  // Snoop parked by F1, counting one at T3 in this cycle
  logic snoop_parked_f1;

  always_comb begin
    snoop_parked_f1 = table_snoop[f1_q.trk[RamAddrWidth-1:0]];
    for (int unsigned b = 0; b < NumBanks; b++) begin
      snoop_parked_f1 = snoop_parked_f1 ||
                        (tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcSnoop &&
                         tag_outcome_t3[b].outcome == OutParkTrk && tag_outcome_t3[b].trk == f1_q.trk);
    end
  end

  f2_info_t   f2_d;
  f2_info_t   f2_q;
  line_data_t f2_line_d;
  line_data_t f2_line_q;

  always_comb begin
    go_state_e go;
    logic      cacheable_go;
    logic      nc_read;
    logic      own_failed;
    logic      is_write;
    logic      failed;
    logic      reissue;
    logic      members;
    logic      held_read;
    logic      serve_read;

    go = fill_f1_go_state;
    cacheable_go = go_is_cacheable(go);
    nc_read      = fill_f1_entry.kind == TrkRdCurr ||
                   (fill_f1_entry.kind inside {TrkRdShared, TrkRdAny} && !cacheable_go);
    // GO-I on an RdOwn or RdOwnNoData that carries a write re-issues the write
    reissue    = fill_f1_entry.kind inside {TrkRdOwn, TrkRdOwnNoData} && go == GoI &&
                 fill_f1_entry.primary_kind == OpWrite;
    own_failed = fill_f1_entry.kind inside {TrkRdOwn, TrkRdOwnNoData} && !cacheable_go &&
                 !reissue;
    is_write = trk_is_write(fill_f1_entry.kind);
    failed = (go == GoErr && fill_f1_entry.kind != TrkRdCurr) || own_failed;
    members = table_has_merged[f1_q.trk[RamAddrWidth-1:0]];
    // With a snoop parked, a read primary is released at F2 like one without
    // members, and the merged requests go back at the release broadcast. The
    // snoop would otherwise wait for the primary's replay and the settle.
    held_read = members && fill_f1_entry.cacheable && cacheable_go &&
                fill_f1_entry.primary_kind == OpRead && !snoop_parked_f1;
    // A read primary freed here is answered from the fill when its port holds
    // a return slot credit that it can use. Without one it is woken to be
    // presented again, and its way is kept for it at F2 so that no other
    // allocation takes the line first.
    serve_read = fill_f1_entry.cacheable && cacheable_go &&
                 fill_f1_entry.primary_kind == OpRead && !held_read;

    f2_d.valid = f1_q.valid;
    f2_d.trk = f1_q.trk;
    f2_d.bank = f1_q.bank;
    f2_d.ram_write = trk_fills_ram(fill_f1_entry.kind) && cacheable_go;
    f2_d.tag_update = fill_f1_entry.cacheable;
    f2_d.pending_only = 1'b0;
    f2_d.tag_state = cacheable_go ? go_to_mesi(go) : MesiI;
    f2_d.serve_read = serve_read;
    f2_d.replay         = (fill_f1_entry.cacheable && cacheable_go &&
                           fill_f1_entry.primary_kind inside {OpWrite, OpAtomic}) ||
                          held_read || reissue;
    f2_d.keep = f2_d.replay && cacheable_go;
    f2_d.kept = 1'b0;
    f2_d.set = set_idx_t'(fill_f1_entry.addr[BankWidth+:SetWidth]);
    f2_d.way = fill_f1_entry.way;
    f2_d.wake_fill = (fill_f1_entry.cacheable && cacheable_go && !held_read) || reissue;
    f2_d.cpl_valid = nc_read || own_failed || is_write || serve_read;
    f2_d.slot_need = nc_read || serve_read;
    f2_d.resp = failed ? AxiRespSlvErr : AxiRespOkay;
    f2_d.has_data = nc_read || serve_read ||
                    (own_failed && fill_f1_entry.primary_kind == OpAtomic);
    f2_d.port = fill_f1_entry.port;
    f2_d.slot = fill_f1_entry.slot;
    f2_d.flush = trk_is_flush(fill_f1_entry.kind);
    f2_d.broadcast = fill_f1_entry.kind != TrkCacheFlush;
    f2_d.credit = op_takes_credit(fill_f1_entry.primary_kind) && !f1_q.early_credit;
    f2_d.part = fill_f1_entry.part;
    f2_d.addr = fill_f1_entry.addr;
    f2_d.hold = members && (nc_read || own_failed);
    f2_d.served = members && (nc_read || own_failed);
    f2_d.wake_merged = members && (nc_read || own_failed || reissue);
    f2_d.wake_primary = held_read;
    f2_d.wait_wake = is_write && table_wake_pending[f1_q.trk[RamAddrWidth-1:0]];
    f2_d.urgent = f2_d.replay && !held_read && !reissue;

    // A settled tracker gives back its address and credit, and clears the
    // pending bit of a line it installed, unless the bit is left to the read
    // primary of a reserve settle, which holds its return slot. The line of a
    // read primary that went back for want of a slot is kept for it.
    if (f1_q.settle) begin
      f2_d.ram_write      = 1'b0;
      f2_d.tag_update     = fill_f1_entry.cacheable && cacheable_go &&
                            !table_reserved[f1_q.trk[RamAddrWidth-1:0]];
      f2_d.pending_only   = 1'b1;
      f2_d.keep           = 1'b0;
      f2_d.kept           = table_primary_back[f1_q.trk[RamAddrWidth-1:0]];
      f2_d.serve_read      = 1'b0;
      f2_d.replay         = 1'b0;
      f2_d.wake_fill      = 1'b0;
      f2_d.cpl_valid      = 1'b0;
      f2_d.slot_need      = 1'b0;
      f2_d.flush          = 1'b0;
      f2_d.hold           = 1'b0;
      f2_d.served         = 1'b0;
      f2_d.wake_merged    = 1'b0;
      f2_d.wake_primary   = 1'b0;
      f2_d.wait_wake      = 1'b0;
      f2_d.urgent         = 1'b0;
    end

    // GO-Err data is replaced by all ones whatever the host sent
    f2_line_d = f1_line;
    if (failed) begin
      f2_line_d = {LineWidth{1'b1}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_q <= '0;
    end else begin
      f2_q <= f2_d;
    end
  end

  always_ff @(posedge clk) begin
    if (f1_q.valid) begin
      f2_line_q <= f2_line_d;
    end
  end

  // ===========================================================================
  // F2: install, deliver, wake and release
  // ===========================================================================
  logic port_ready;
  logic nack;
  logic free;
  logic wake_wait;

  // Return slot credits of each port. A completion that needs a slot takes
  // the reserve credit when it names the entry, and a general credit otherwise.
  cpl_credit_count_t credit_count_q [NumPorts];
  logic              reserve_valid_q[NumPorts];
  port_slot_t        reserve_slot_q [NumPorts];
  logic              reserve_hit;
  logic              general_hit;
  logic              credit_use;

  always_comb begin
    reserve_hit = 1'b0;
    general_hit = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (f2_q.port == PortIdxWidth'(p)) begin
        reserve_hit = reserve_valid_q[p] && (reserve_slot_q[p] == f2_q.slot);
        general_hit = credit_count_q[p] != '0;
      end
    end
  end

  assign port_ready = !f2_q.slot_need || reserve_hit || general_hit;
  assign credit_use = f2_q.valid && f2_q.cpl_valid && f2_q.slot_need && port_ready;

  // Credit use and recall of each port
  logic reserve_use[NumPorts];
  logic general_use[NumPorts];
  logic recall_done[NumPorts];

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      logic here;
      here           = credit_use && (f2_q.port == PortIdxWidth'(p));
      reserve_use[p] = here && reserve_hit;
      general_use[p] = here && !reserve_hit;
      recall_done[p] = port_mshr_cpl_credit[p].recall &&
                       (credit_count_q[p] > cpl_credit_count_t'(general_use[p]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        credit_count_q[p]  <= '0;
        reserve_valid_q[p] <= 1'b0;
        reserve_slot_q[p]  <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        credit_count_q[p] <= credit_count_q[p] +
                             cpl_credit_count_t'(port_mshr_cpl_credit[p].grant) -
                             cpl_credit_count_t'(general_use[p]) -
                             cpl_credit_count_t'(recall_done[p]);
        reserve_valid_q[p] <= port_mshr_cpl_credit[p].reserve_grant ||
                              (reserve_valid_q[p] && !reserve_use[p] &&
                               !port_mshr_cpl_credit[p].reserve_recall);
        if (port_mshr_cpl_credit[p].reserve_grant) begin
          reserve_slot_q[p] <= port_mshr_cpl_credit[p].reserve_slot;
        end
      end
    end
  end

  assign nack = f2_q.valid && f2_q.cpl_valid && !port_ready && !f2_q.serve_read;
  assign free = f2_q.valid && !f2_q.replay && !f2_q.hold && !f2_q.wait_wake;

  // A re-issued write answered before the retry wake of its sent-back reads
  // has left keeps its tracker, so the wake never names a reused index. The
  // tracker settles when the wake leaves.
  assign wake_wait = f2_q.valid && f2_q.wait_wake;

  always_comb begin
    fill_table_f2.valid    = f2_q.valid;
    fill_table_f2.trk      = f2_q.trk;
    fill_table_f2.free     = free;
    fill_table_f2.replay   = f2_q.replay || f2_q.hold || wake_wait;
    fill_table_f2.served   = f2_q.served || wake_wait;
    fill_table_f2.wake     = f2_q.wake_merged || f2_q.wake_primary;
    fill_table_f2.wake_primary = f2_q.wake_primary;

    fill_free_f2.valid     = free;
    fill_free_f2.trk       = f2_q.trk;
    fill_free_f2.addr      = f2_q.addr;
    fill_free_f2.broadcast = f2_q.broadcast;
    fill_free_f2.credit    = f2_q.credit;
    fill_free_f2.part      = f2_q.part;

    mshr_port_cpl.valid    = f2_q.valid && f2_q.cpl_valid && port_ready;
    mshr_port_cpl.port     = f2_q.port;
    mshr_port_cpl.slot     = f2_q.slot;
    mshr_port_cpl.resp     = f2_q.resp;
    mshr_port_cpl.has_data = f2_q.has_data;
    mshr_port_cpl_line     = f2_line_q;

    for (int unsigned b = 0; b < NumBanks; b++) begin
      mshr_data_fill_f2[b].valid       = f2_q.valid && f2_q.ram_write && f2_q.bank == BankWidth'(b);
      mshr_data_fill_f2[b].set         = f2_q.set;
      mshr_data_fill_f2[b].way         = f2_q.way;
      mshr_data_fill_line_f2[b]        = f2_line_q;
      mshr_tag_fill_f2[b].valid        = f2_q.valid && f2_q.tag_update && f2_q.bank == BankWidth'(b);
      mshr_tag_fill_f2[b].set          = f2_q.set;
      mshr_tag_fill_f2[b].way          = f2_q.way;
      mshr_tag_fill_f2[b].state        = f2_q.tag_state;
      mshr_tag_fill_f2[b].keep         = f2_q.keep;
      mshr_tag_fill_f2[b].kept         = f2_q.kept || (f2_q.serve_read && !port_ready);
      mshr_tag_fill_f2[b].pending_only = f2_q.pending_only;
    end
  end

  // Wakes and flush completion leave one cycle after F2
  logic port_wake_d;
  logic snoop_parked_f2;

  assign port_wake_d = f2_q.valid && ((f2_q.wake_fill && !(f2_q.serve_read && port_ready)) || nack);

  // A write or atomic replay whose tracker holds a parked snoop is sent as
  // urgent, because the snoop is answered only after the replay's release.
  // A park at T3 in the F2 cycle counts as well.
  always_comb begin
    snoop_parked_f2 = table_snoop[f2_q.trk[RamAddrWidth-1:0]];
    for (int unsigned b = 0; b < NumBanks; b++) begin
      snoop_parked_f2 = snoop_parked_f2 ||
                        (tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcSnoop &&
                         tag_outcome_t3[b].outcome == OutParkTrk && tag_outcome_t3[b].trk == f2_q.trk);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_port_wake      <= '0;
      mshr_csr_flush_done <= 1'b0;
    end else begin
      mshr_port_wake.valid <= port_wake_d;
      if (port_wake_d) begin
        mshr_port_wake.port  <= f2_q.port;
        mshr_port_wake.slot  <= f2_q.slot;
        mshr_port_wake.trk   <= f2_q.trk;
        mshr_port_wake.retry <= !f2_q.wake_fill;
        mshr_port_wake.urgent <= f2_q.urgent && snoop_parked_f2;
      end
      mshr_csr_flush_done <= f2_q.valid && f2_q.flush;
    end
  end

  // ===========================================================================
  // Urgent entry for a tracker with a parked snoop
  // ===========================================================================
  // A tracker in a fill queue with a snoop parked on it is copied into this
  // entry, which requests the lane ahead of every queue. The choice is made
  // from flops only. A tracker the queue pick presents in this cycle, or one
  // already in the lane, is not chosen, so no tracker enters the lane twice.
  localparam int unsigned TreeSize = 1 << RamAddrWidth;

  logic [     NumTrackers-1:0] urgent_candidate;
  logic                        urgent_found;
  logic [    RamAddrWidth-1:0] urgent_row;
  logic                        urgent_load;
  urgent_entry_t               urgent_d;
  logic                        urgent_request_d;

  function automatic logic names(logic valid, trk_idx_t trk, trk_idx_t index);
    return valid && trk == index;
  endfunction

  always_comb begin
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      logic in_lane;
      logic presented;
      in_lane = names(s1_q.valid, s1_q.trk, TrkIdxWidth'(t)) ||
                names(f1_q.valid, f1_q.trk, TrkIdxWidth'(t)) ||
                names(f2_q.valid, f2_q.trk, TrkIdxWidth'(t));
      presented = names(urgent_q.valid, urgent_q.trk, TrkIdxWidth'(t)) ||
                  names(fill_req_valid_q && !urgent_request_q, fill_head.trk, TrkIdxWidth'(t));
      urgent_candidate[t] = table_parked_fill[t] && !skip_q[t] && !in_lane && !presented;
    end
  end

  // Lowest candidate first, by a tree of pairs
  always_comb begin
    logic                    found[TreeSize];
    logic [RamAddrWidth-1:0] index[TreeSize];
    for (int unsigned t = 0; t < TreeSize; t++) begin
      found[t] = (t < NumTrackers) ? urgent_candidate[t] : 1'b0;
      index[t] = RamAddrWidth'(t);
    end
    for (int unsigned level = 0; level < RamAddrWidth; level++) begin
      for (int unsigned t = 0; t < TreeSize; t += 2 << level) begin
        if (!found[t]) begin
          found[t] = found[t+(1<<level)];
          index[t] = index[t+(1<<level)];
        end
      end
    end
    urgent_found = found[0];
    urgent_row   = index[0];
  end

  always_comb begin
    urgent_load         = urgent_found && (!urgent_q.valid || urgent_take);
    urgent_d.valid      = urgent_load || (urgent_q.valid && !urgent_take);
    urgent_d.trk        = TrkIdxWidth'(urgent_row);
    urgent_d.bank       = table_entry[urgent_row].addr[BankWidth-1:0];
    urgent_d.group      = table_entry[urgent_row].group;
    if (!urgent_load) begin
      urgent_d.trk   = urgent_q.trk;
      urgent_d.bank  = urgent_q.bank;
      urgent_d.group = urgent_q.group;
    end
    urgent_request_d = urgent_d.valid && release_count[urgent_d.bank] <= ReleaseLimit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_q         <= '0;
      urgent_request_q <= 1'b0;
    end else begin
      urgent_q         <= urgent_d;
      urgent_request_q <= urgent_request_d;
    end
  end

  // Skip bits, one per tracker, for the entry its record names. A new entry
  // of the tracker replaces the record and clears the bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        if (urgent_load && urgent_row == RamAddrWidth'(t)) begin
          skip_q[t] <= 1'b1;
        end else if (trk_push[t] ||
                     (fill_take && head_current && fill_head.trk == TrkIdxWidth'(t))) begin
          skip_q[t] <= 1'b0;
        end
      end
    end
  end

endmodule

// -----------------------------------------------------------------------------
// dh_mshr_chk.sv : assertions for dh_mshr
// -----------------------------------------------------------------------------
module dh_mshr_chk
  import dh_pkg::*;
  import dh_mshr_pkg::*;
#(
    parameter int unsigned NumTrackers   = DefaultTrackers,
    parameter int unsigned NumPorts      = DefaultPorts,
    parameter int unsigned NumPartitions = DefaultPartitions,
    parameter int unsigned RingWidth     = unsigned'($clog2(NumTrackers + 1)),
    parameter int unsigned RelCountWidth = 4,
    parameter int unsigned ReleaseDepth  = 8,
    parameter int unsigned ParkedBound   = 24
) (
    // Each property looks at a few fields of the buses it watches
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                               clk,
    input logic                               rst_n,
    input trk_offer2_t                        mshr_tag_offer     [   NumBanks],
    input trk_alloc_t                         tag_mshr_alloc_t3  [   NumBanks],
    input trk_lookup_t                        mshr_tag_lookup_t2 [   NumBanks],
    input line_addr_t                         table_addr         [NumTrackers],
    input logic           [  NumTrackers-1:0] table_addr_live,
    input logic           [  NumTrackers-1:0] trk_live,
    input logic           [    RingWidth-1:0] ring_count,
    input logic           [              1:0] slot_count         [   NumBanks],
    input logic           [     NumBanks-1:0] spill,
    input trk_free_t                          replay_free_t4     [   NumBanks],
    input logic                               mshr_arb_fill_req  [   NumBanks],
    input logic                               arb_mshr_fill_grant[   NumBanks],
    input logic                               mshr_d2h_req_valid [   NumBanks],
    input d2h_req_t                           mshr_d2h_req       [   NumBanks],
    input logic                               d2h_mshr_req_ready [   NumBanks],
    input fill_write_t                        mshr_data_fill_f2  [   NumBanks],
    input fill_state_t                        mshr_tag_fill_f2   [   NumBanks],
    input port_cpl_t                          mshr_port_cpl,
    input trk_wake_t                          mshr_port_wake,
    input credit_return_t                     mshr_arb_credit    [ NumBanks+1],
    input trk_go_t                            h2drx_mshr_go,
    input trk_data_t                          h2drx_mshr_data,
    input logic           [RelCountWidth-1:0] release_count      [   NumBanks],
    input logic           [     NumBanks-1:0] request_full,
    input logic           [    RingWidth-1:0] misc_count,
    input logic                               early_credit,
    input trk_idx_t                           early_trk,
    input logic                               free_f2_valid,
    input trk_idx_t                           free_f2_trk,
    input logic                               free_f2_credit,
    input trk_merge_t                         tag_mshr_merge_t3  [   NumBanks],
    input merge_back_t                        port_mshr_back     [   NumPorts],
    input logic           [  NumTrackers-1:0] table_has_merged,
    input logic           [  NumTrackers-1:0] hold,
    input logic           [  NumTrackers-1:0] replay,
    input logic           [NumBanks+1:0]      wake_push,
    input trk_idx_t                           wake_push_trk      [ NumBanks+2],
    input outcome_t                           tag_outcome_t3     [   NumBanks],
    input logic           [  NumTrackers-1:0] parked_fill,
    input logic           [  NumTrackers-1:0] snoop,
    input logic                               f2_valid,
    input trk_idx_t                           f2_trk,
    input logic           [  NumTrackers-1:0] served,
    input logic           [  NumTrackers-1:0] woken,
    input trk_entry_t                         table_entry        [NumTrackers],
    input logic           [              1:0] primary_left,
    input trk_idx_t                           primary_left_trk   [          2],
    input trk_settle_t                        table_settle       [  NumSettle],
    input logic           [     NumBanks-1:0] reserved_primary_t3,
    input logic           [     NumBanks-1:0] last_t3,
    input logic                               settle_f1,
    input trk_idx_t                           settle_f1_trk,
    input logic                               settle_f2,
    input trk_idx_t                           settle_f2_trk,
    input logic                               serve_read_f2,
    input logic                               slot_credit_f2,
    input logic                               wake_f2
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Checks start one cycle after reset so that rst_n stays an asynchronous net
  logic check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= 1'b1;
    end
  end

  localparam int unsigned RowWidth = unsigned'($clog2(NumTrackers));

  // ===========================================================================
  // Offers and allocation
  // ===========================================================================
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic     addr_taken;
    d2h_req_t request;

    d2h_req_t request_q;
    logic     waiting_q;

    assign request = mshr_d2h_req[b];

    // Explicit history registers; $past inside a generate scope is avoided
    always_ff @(posedge clk) begin
      request_q <= request;
      waiting_q <= mshr_d2h_req_valid[b] && !d2h_mshr_req_ready[b];
    end

    always_comb begin
      addr_taken = 1'b0;
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        addr_taken = addr_taken ||
                     (table_addr_live[t] && table_addr[t] == tag_mshr_alloc_t3[b].addr);
      end
    end

    trk_offer2_t offer_q;

    always_ff @(posedge clk) begin
      offer_q <= mshr_tag_offer[b];
    end

    for (genvar k = 0; k < 2; k++) begin : g_cand
      a_offer_idle :
      assert property (@(posedge clk) disable iff (!check_q)
                       mshr_tag_offer[b].cand[k].valid |->
                       !trk_live[mshr_tag_offer[b].cand[k].trk[RowWidth-1:0]])
      else $error("dh_mshr: live tracker offered");
    end

    a_offer_pair :
    assert property (@(posedge clk) disable iff (!check_q)
                     mshr_tag_offer[b].cand[1].valid |-> mshr_tag_offer[b].cand[0].valid &&
                     mshr_tag_offer[b].cand[0].trk != mshr_tag_offer[b].cand[1].trk)
    else $error("dh_mshr: offer candidates out of order or equal");

    logic reissue;

    assign reissue = trk_live[tag_mshr_alloc_t3[b].trk[RowWidth-1:0]] &&
                     table_addr_live[tag_mshr_alloc_t3[b].trk[RowWidth-1:0]] &&
                     table_addr[tag_mshr_alloc_t3[b].trk[RowWidth-1:0]] ==
                     tag_mshr_alloc_t3[b].addr;

    // The T3 record names a candidate of the previous cycle
    a_alloc_offered :
    assert property (@(posedge clk) disable iff (!check_q)
                     tag_mshr_alloc_t3[b].valid && !reissue |->
                     (offer_q.cand[0].valid && tag_mshr_alloc_t3[b].trk == offer_q.cand[0].trk) ||
                     (offer_q.cand[1].valid && tag_mshr_alloc_t3[b].trk == offer_q.cand[1].trk))
    else $error("dh_mshr: allocation of a tracker that was not offered");

    a_reissue_write :
    assert property (@(posedge clk) disable iff (!check_q)
                     tag_mshr_alloc_t3[b].valid && reissue |->
                     tag_mshr_alloc_t3[b].kind inside {TrkWrInv, TrkItoMWr} &&
                     tag_mshr_alloc_t3[b].pull_valid)
    else $error("dh_mshr: re-issue of a live tracker as anything but a pulled write");

    a_merge_live :
    assert property (@(posedge clk) disable iff (!check_q)
                     tag_mshr_merge_t3[b].valid |->
                     table_addr_live[tag_mshr_merge_t3[b].trk[RowWidth-1:0]] &&
                     int'(tag_mshr_merge_t3[b].port) < int'(NumPorts))
    else $error("dh_mshr: merge into a tracker without an address");

    // The fill lane reads a tracker's fields from the RAM of its line's bank
    a_alloc_bank :
    assert property (@(posedge clk) disable iff (!check_q)
                     tag_mshr_alloc_t3[b].valid |->
                     tag_mshr_alloc_t3[b].addr[BankWidth-1:0] == BankWidth'(unsigned'(b)))
    else $error("dh_mshr: allocation in the wrong bank");

    a_alloc_unique :
    assert property (@(posedge clk) disable iff (!check_q)
                     tag_mshr_alloc_t3[b].valid && tag_mshr_alloc_t3[b].kind != TrkCacheFlush &&
                     !reissue |-> !addr_taken)
    else $error("dh_mshr: second tracker for a line");

    a_lookup_live :
    assert property (@(posedge clk) disable iff (!check_q)
                     mshr_tag_lookup_t2[b].hit |->
                     table_addr_live[mshr_tag_lookup_t2[b].trk[RowWidth-1:0]])
    else $error("dh_mshr: lookup names a tracker without an address");

    a_grant_requested :
    assert property (@(posedge clk) disable iff (!check_q)
                     arb_mshr_fill_grant[b] |-> mshr_arb_fill_req[b])
    else $error("dh_mshr: fill grant without a request");

    a_request_held :
    assert property (@(posedge clk) disable iff (!check_q)
                     waiting_q |-> mshr_d2h_req_valid[b] && request == request_q)
    else $error("dh_mshr: host request changed before ready");

    a_data_fill_state :
    assert property (@(posedge clk) disable iff (!check_q)
                     mshr_data_fill_f2[b].valid |-> mshr_tag_fill_f2[b].valid &&
                     mshr_tag_fill_f2[b].state != MesiI &&
                     mshr_tag_fill_f2[b].way == mshr_data_fill_f2[b].way &&
                     mshr_tag_fill_f2[b].set == mshr_data_fill_f2[b].set)
    else $error("dh_mshr: data fill without its state update");

    a_request_room :
    assert property (@(posedge clk) disable iff (!check_q)
                     tag_mshr_alloc_t3[b].valid |-> !request_full[b])
    else $error("dh_mshr: host request queue full");

    a_release_room :
    assert property (@(posedge clk) disable iff (!check_q)
                     int'(release_count[b]) <= int'(ReleaseDepth))
    else $error("dh_mshr: release queue over its depth");
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_pair
    for (genvar c = b + 1; c < NumBanks; c++) begin : g_other
      for (genvar k = 0; k < 4; k++) begin : g_cand
        a_offer_distinct :
        assert property (@(posedge clk) disable iff (!check_q)
                         mshr_tag_offer[b].cand[k/2].valid && mshr_tag_offer[c].cand[k%2].valid |->
                         mshr_tag_offer[b].cand[k/2].trk != mshr_tag_offer[c].cand[k%2].trk)
        else $error("dh_mshr: one tracker offered to two banks");
      end
    end
  end

  // ===========================================================================
  // Tracker conservation
  // ===========================================================================
  int offered;
  int freeing;

  always_comb begin
    offered = 0;
    freeing = 0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      offered = offered + int'(slot_count[b]);
      freeing = freeing + int'(replay_free_t4[b].valid);
    end
  end

  // A replay free spends one cycle between the table and the ring
  a_conserved :
  assert property (@(posedge clk) disable iff (!check_q) int'(ring_count) + offered + freeing +
      $countones(
      trk_live
  ) == int'(NumTrackers))
  else $error("dh_mshr: tracker index lost or duplicated");

  // Only an offer that no T2 decision or T3 record can take goes back to the ring
  for (genvar b = 0; b < NumBanks; b++) begin : g_spill
    a_spill_untaken :
    assert property (@(posedge clk) disable iff (!check_q)
                     spill[b] |-> !tag_mshr_alloc_t3[b].valid && slot_count[b] != 2'd0)
    else $error("dh_mshr: offer handed back while a bank allocates it");
  end

  // ===========================================================================
  // GO ahead of the search
  // ===========================================================================
  // A GO that reaches the unit in the T1 cycle of an op or earlier must be in
  // its T2 result. With the snoop path four cycles long from H2D Req to T1,
  // this keeps a GO that arrived with the snoop or earlier ahead of it.
  logic      [NumTrackers-1:0] go_in_q;
  go_state_e                   go_in_state_q[NumTrackers];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_in_q <= '0;
    end else begin
      if (h2drx_mshr_go.valid) begin
        go_in_q[h2drx_mshr_go.trk[RowWidth-1:0]] <= 1'b1;
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (tag_mshr_alloc_t3[b].valid) begin
          go_in_q[tag_mshr_alloc_t3[b].trk[RowWidth-1:0]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (h2drx_mshr_go.valid) begin
      go_in_state_q[h2drx_mshr_go.trk[RowWidth-1:0]] <= h2drx_mshr_go.state;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_go_order
    trk_idx_t trk;

    assign trk = mshr_tag_lookup_t2[b].trk;

    a_go_before_search :
    assert property (@(posedge clk) disable iff (!check_q)
                     mshr_tag_lookup_t2[b].hit && go_in_q[trk[RowWidth-1:0]] |->
                     mshr_tag_lookup_t2[b].go_seen &&
                     mshr_tag_lookup_t2[b].go_state == go_in_state_q[trk[RowWidth-1:0]])
    else $error("dh_mshr: bank %0d search misses the GO of tracker %0d", b, trk);
  end

  // ===========================================================================
  // Fill lane and host inputs
  // ===========================================================================
  logic [NumBanks-1:0] fill_req_vec;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      fill_req_vec[b] = mshr_arb_fill_req[b];
    end
  end

  a_misc_live :
  assert property (@(posedge clk) disable iff (!check_q) int'(misc_count) <= $countones(trk_live))
  else $error("dh_mshr: completion queue holds more than the live trackers");

  a_one_fill_request :
  assert property (@(posedge clk) disable iff (!check_q) $onehot0(fill_req_vec))
  else $error("dh_mshr: two fill requests at once");

  a_go_live :
  assert property (@(posedge clk) disable iff (!check_q)
                   h2drx_mshr_go.valid |-> trk_live[h2drx_mshr_go.trk[RowWidth-1:0]])
  else $error("dh_mshr: GO for an idle tracker");

  a_data_live :
  assert property (@(posedge clk) disable iff (!check_q)
                   h2drx_mshr_data.valid |-> trk_live[h2drx_mshr_data.trk[RowWidth-1:0]])
  else $error("dh_mshr: data for an idle tracker");

  a_cpl_port :
  assert property (@(posedge clk) disable iff (!check_q)
                   mshr_port_cpl.valid |-> int'(mshr_port_cpl.port) < int'(NumPorts))
  else $error("dh_mshr: completion to a missing port");

  a_wake_port :
  assert property (@(posedge clk) disable iff (!check_q)
                   mshr_port_wake.valid |-> int'(mshr_port_wake.port) < int'(NumPorts))
  else $error("dh_mshr: wake to a missing port");

  // ===========================================================================
  // Merge lists
  // ===========================================================================
  // Merged requests are left at a free only to go back at its release, which
  // happens for a read primary with a snoop parked on the tracker
  a_free_settled :
  assert property (@(posedge clk) disable iff (!check_q)
                   free_f2_valid |-> (!table_has_merged[free_f2_trk[RowWidth-1:0]] ||
                                      snoop[free_f2_trk[RowWidth-1:0]]) &&
                   !hold[free_f2_trk[RowWidth-1:0]])
  else $error("dh_mshr: tracker freed with merged requests or a wake queued");

  for (genvar k = 0; k < NumBanks + 2; k++) begin : g_wake_push
    a_wake_once :
    assert property (@(posedge clk) disable iff (!check_q)
                     wake_push[k] |-> !hold[wake_push_trk[k][RowWidth-1:0]])
    else $error("dh_mshr: second merge wake queued for one tracker");
  end

  // A back comes for a replaying tracker whose merge wake has left
  for (genvar p = 0; p < NumPorts; p++) begin : g_back_state
    a_back_replay :
    assert property (@(posedge clk) disable iff (!check_q)
                     port_mshr_back[p].valid |->
                     !hold[port_mshr_back[p].trk[RowWidth-1:0]] &&
                     replay[port_mshr_back[p].trk[RowWidth-1:0]])
    else $error("dh_mshr: back for a tracker held or not replaying");
  end

  for (genvar p = 1; p < NumPorts; p++) begin : g_back
    a_back_one_tracker :
    assert property (@(posedge clk) disable iff (!check_q)
                     port_mshr_back[p].valid && port_mshr_back[0].valid |->
                     port_mshr_back[p].trk == port_mshr_back[0].trk)
    else $error("dh_mshr: backs of one cycle name two trackers");
  end

  // ===========================================================================
  // Early credits
  // ===========================================================================
  logic     [2:0] early_pipe_q;
  trk_idx_t       early_trk_q  [3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_pipe_q <= '0;
    end else begin
      early_pipe_q <= {early_pipe_q[1:0], early_credit};
    end
  end

  always_ff @(posedge clk) begin
    early_trk_q[0] <= early_trk;
    early_trk_q[1] <= early_trk_q[0];
    early_trk_q[2] <= early_trk_q[1];
  end

  a_early_freed :
  assert property (@(posedge clk) disable iff (!check_q)
                   early_pipe_q[2] |-> free_f2_valid && free_f2_trk == early_trk_q[2] &&
                   !free_f2_credit)
  else $error("dh_mshr: early credit for a tracker not freed at F2");

  a_early_lane :
  assert property (@(posedge clk) disable iff (!check_q)
                   !(early_credit && free_f2_valid && free_f2_credit))
  else $error("dh_mshr: early and F2 credits on one lane");

  // ===========================================================================
  // Fill of a tracker with a parked snoop
  // ===========================================================================
  // The count is the cycles since the tracker was first both queued and parked
  localparam int unsigned WaitWidth = unsigned'($clog2(ParkedBound + 2));

  for (genvar t = 0; t < NumTrackers; t++) begin : g_parked
    logic [WaitWidth-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!parked_fill[t]) begin
        wait_q <= '0;
      end else if (int'(wait_q) <= int'(ParkedBound)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    a_parked_filled :
    assert property (@(posedge clk) disable iff (!check_q)
                     parked_fill[t] |-> int'(wait_q) <= int'(ParkedBound))
    else
      $error("dh_mshr: tracker %0d with a parked snoop not filled in %0d cycles", t, ParkedBound);
  end

  // The same bound, taken from the unit's inputs rather than the table's
  // parked bit: park, cacheable GO and data in any order, the same cycle
  // included. A read primary must also be freed at that F2, since its
  // parked snoop waits for the release.
  logic [NumTrackers-1:0] watch_fills_q;
  logic [NumTrackers-1:0] watch_read_q;
  logic [NumTrackers-1:0] watch_go_q;
  logic [NumTrackers-1:0] watch_data_q;
  logic [NumTrackers-1:0] watch_park_q;
  logic [NumTrackers-1:0] watch_f2_q;
  logic [NumTrackers-1:0] watch_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_fills_q <= '0;
      watch_read_q  <= '0;
      watch_go_q    <= '0;
      watch_data_q  <= '0;
      watch_park_q  <= '0;
      watch_f2_q    <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        logic alloc;
        alloc = 1'b0;
        for (int unsigned b = 0; b < NumBanks; b++) begin
          if (tag_mshr_alloc_t3[b].valid && tag_mshr_alloc_t3[b].trk == TrkIdxWidth'(t)) begin
            alloc = 1'b1;
            watch_fills_q[t] <= trk_fills_ram(tag_mshr_alloc_t3[b].kind);
            watch_read_q[t]  <= tag_mshr_alloc_t3[b].primary_kind == OpRead;
          end
        end
        if (alloc) begin
          watch_go_q[t]   <= 1'b0;
          watch_data_q[t] <= 1'b0;
          watch_park_q[t] <= 1'b0;
          watch_f2_q[t]   <= 1'b0;
        end else begin
          if (h2drx_mshr_go.valid && h2drx_mshr_go.trk == TrkIdxWidth'(t)) begin
            watch_go_q[t] <= go_is_cacheable(h2drx_mshr_go.state);
          end
          if (h2drx_mshr_data.valid && h2drx_mshr_data.trk == TrkIdxWidth'(t)) begin
            watch_data_q[t] <= 1'b1;
          end
          for (int unsigned b = 0; b < NumBanks; b++) begin
            if (tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcSnoop &&
                tag_outcome_t3[b].outcome == OutParkTrk &&
                tag_outcome_t3[b].trk == TrkIdxWidth'(t)) begin
              watch_park_q[t] <= 1'b1;
            end
          end
          if (f2_valid && f2_trk == TrkIdxWidth'(t)) begin
            watch_f2_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  assign watch_due = watch_fills_q & watch_go_q & watch_data_q & watch_park_q & ~watch_f2_q;

  for (genvar t = 0; t < NumTrackers; t++) begin : g_watch
    logic [WaitWidth-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!watch_due[t]) begin
        wait_q <= '0;
      end else if (int'(wait_q) <= int'(ParkedBound)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    a_parked_complete_filled :
    assert property (@(posedge clk) disable iff (!check_q)
                     watch_due[t] |-> int'(wait_q) <= int'(ParkedBound))
    else
      $error(
          "dh_mshr: tracker %0d parked, with GO and data, not filled in %0d cycles", t, ParkedBound
      );
  end

  a_parked_read_freed :
  assert property (@(posedge clk) disable iff (!check_q)
                   f2_valid && watch_due[f2_trk[RowWidth-1:0]] &&
                   watch_read_q[f2_trk[RowWidth-1:0]] |->
                   free_f2_valid && free_f2_trk == f2_trk)
  else $error("dh_mshr: read tracker %0d with a parked snoop kept past its F2", f2_trk);

  // A read freed at F2 is answered from its fill when its port has a usable
  // return slot credit, and woken to be presented again otherwise
  a_fill_read_answered :
  assert property (@(posedge clk) disable iff (!check_q)
                   serve_read_f2 |-> free_f2_valid &&
                                     (slot_credit_f2 ? mshr_port_cpl.valid &&
                                                       mshr_port_cpl.has_data && !wake_f2 :
                                                       !mshr_port_cpl.valid && wake_f2))
  else $error("dh_mshr: read freed at F2 neither answered from its fill nor woken");

  // ===========================================================================
  // Snoops parked on trackers held for replays
  // ===========================================================================
  // A snoop waits for the replay of a write or atomic primary, and for merged
  // requests already woken, but never for a read primary or for merged
  // requests still to be woken. Such a tracker stays held only while a wake
  // that names it is queued or, for a read primary, while its port may still
  // report a back.
  for (genvar t = 0; t < NumTrackers; t++) begin : g_snoop_held
    logic left;

    assign left = (primary_left[0] && primary_left_trk[0] == TrkIdxWidth'(t)) ||
                  (primary_left[1] && primary_left_trk[1] == TrkIdxWidth'(t));

    a_snoop_not_held :
    assert property (@(posedge clk) disable iff (!check_q)
                     snoop[t] && replay[t] && !woken[t] &&
                     (served[t] || table_entry[t].primary_kind == OpRead) |-> hold[t] || left)
    else $error("dh_mshr: snoop parked on tracker %0d waits for a replay it need not", t);
  end

  // One settle per tracker at a time, and a reserve settle only ahead of the
  // read primary's replay
  for (genvar k = 0; k < NumSettle; k++) begin : g_settle
    for (genvar j = k + 1; j < NumSettle; j++) begin : g_other
      a_settle_once :
      assert property (@(posedge clk) disable iff (!check_q)
                       table_settle[k].valid && table_settle[j].valid |->
                       table_settle[k].trk != table_settle[j].trk)
      else $error("dh_mshr: tracker %0d settled twice in a cycle", table_settle[k].trk);
    end

    a_reserve_ahead :
    assert property (@(posedge clk) disable iff (!check_q)
                     table_settle[k].valid && table_settle[k].reserve |->
                     replay[table_settle[k].trk[RowWidth-1:0]] &&
                     !served[table_settle[k].trk[RowWidth-1:0]] &&
                     table_entry[table_settle[k].trk[RowWidth-1:0]].primary_kind == OpRead)
    else
      $error("dh_mshr: reserve settle of tracker %0d after its read primary", table_settle[k].trk);
  end

  // The read primary of a reserve settle that kept the pending bit at T2 is
  // seen before the settle's F1, which then clears the bit
  for (genvar b = 0; b < NumBanks; b++) begin : g_reserve_t3
    a_reserve_clear_seen :
    assert property (@(posedge clk) disable iff (!check_q)
                     reserved_primary_t3[b] && !last_t3[b] |->
                     !(settle_f1 && settle_f1_trk == tag_outcome_t3[b].trk) &&
                     !(settle_f2 && settle_f2_trk == tag_outcome_t3[b].trk))
    else
      $error(
          "dh_mshr: read primary of tracker %0d passed T2 after its settle's F1",
          tag_outcome_t3[b].trk
      );
  end

  for (genvar k = 0; k <= NumBanks; k++) begin : g_credit
    a_credit_part :
    assert property (@(posedge clk) disable iff (!check_q)
                     mshr_arb_credit[k].valid |-> int'(mshr_arb_credit[k].part) < int'(NumPartitions))
    else $error("dh_mshr: credit for a missing partition");
  end

endmodule

bind dh_mshr dh_mshr_chk #(
    .NumTrackers  (NumTrackers),
    .NumPorts     (NumPorts),
    .NumPartitions(NumPartitions),
    .RelCountWidth(RelCountWidth),
    .ReleaseDepth (ReleaseDepth)
) u_mshr_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .mshr_tag_offer     (mshr_tag_offer),
    .tag_mshr_alloc_t3  (tag_mshr_alloc_t3),
    .mshr_tag_lookup_t2 (mshr_tag_lookup_t2),
    .table_addr         (table_addr),
    .table_addr_live    (table_addr_live),
    .trk_live           (trk_live),
    .ring_count         (u_freelist.ring_count_q),
    .slot_count         (u_freelist.slot_count_q),
    .spill              (u_freelist.spill),
    .replay_free_t4     (replay_free_t4_q),
    .mshr_arb_fill_req  (mshr_arb_fill_req),
    .arb_mshr_fill_grant(arb_mshr_fill_grant),
    .mshr_d2h_req_valid (mshr_d2h_req_valid),
    .mshr_d2h_req       (mshr_d2h_req),
    .d2h_mshr_req_ready (d2h_mshr_req_ready),
    .mshr_data_fill_f2  (mshr_data_fill_f2),
    .mshr_tag_fill_f2   (mshr_tag_fill_f2),
    .mshr_port_cpl      (mshr_port_cpl),
    .mshr_port_wake     (mshr_port_wake),
    .mshr_arb_credit    (mshr_arb_credit),
    .h2drx_mshr_go      (h2drx_mshr_go),
    .h2drx_mshr_data    (h2drx_mshr_data),
    .release_count      (release_count),
    .request_full       (request_full),
    .misc_count         (u_fill.misc_count),
    .early_credit       (fill_credit_s0.valid),
    .early_trk          (u_fill.s0.trk),
    .free_f2_valid      (fill_free_f2.valid),
    .free_f2_trk        (fill_free_f2.trk),
    .free_f2_credit     (fill_free_f2.credit),
    .tag_mshr_merge_t3  (tag_mshr_merge_t3),
    .port_mshr_back     (port_mshr_back),
    .table_has_merged   (table_has_merged),
    .hold               (u_table.hold_q),
    .replay             (table_replay),
    .wake_push          (u_table.wake_push),
    .wake_push_trk      (u_table.wake_push_trk),
    .tag_outcome_t3     (tag_outcome_t3),
    .parked_fill        (table_parked_fill),
    .snoop              (table_snoop),
    .f2_valid           (fill_table_f2.valid),
    .f2_trk             (fill_table_f2.trk),
    .served             (u_table.served_q),
    .woken              (table_woken),
    .table_entry        (table_entry),
    .primary_left       (u_table.primary_left_q),
    .primary_left_trk   (u_table.primary_left_trk_q),
    .table_settle       (table_settle),
    .reserved_primary_t3(u_table.t3_reserved_primary),
    .last_t3            (u_table.lookup_last_t3_q),
    .settle_f1          (u_fill.f1_q.valid && u_fill.f1_q.settle),
    .settle_f1_trk      (u_fill.f1_q.trk),
    .settle_f2          (u_fill.f2_q.valid && u_fill.f2_q.pending_only),
    .settle_f2_trk      (u_fill.f2_q.trk),
    .serve_read_f2      (u_fill.f2_q.valid && u_fill.f2_q.serve_read),
    .slot_credit_f2     (u_fill.port_ready),
    .wake_f2            (u_fill.port_wake_d)
);

// -----------------------------------------------------------------------------
// dh_port_pick.sv : presentation, R line and B picks
// -----------------------------------------------------------------------------
module dh_port_pick
  import dh_pkg::*;
  import dh_port_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    // entries
    input  entry_t     ent_q             [PortOutstanding],
    input  entry_vec_t older_q           [PortOutstanding],
    input  entry_vec_t slot_need_vec,
    input  entry_vec_t head_vec,
    input  entry_vec_t follower_of_vec,
    input  entry_vec_t urge_vec,
    input  entry_vec_t urge_now_vec,
    // return slots
    input  logic       pick_head_ok,
    input  logic       pick_other_ok,
    input  logic       new_grant,
    // new read
    input  logic       rd_alloc_valid,
    // Only the line fields of a new read are presented
    /* verilator lint_off UNUSEDSIGNAL */
    input  ent_alloc_t rd_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  port_slot_t rd_idx,
    input  logic       new_hold,
    // presentation
    output logic       port_arb_req_valid,
    output port_req_t  port_arb_req,
    input  logic       arb_port_req_ready,
    output logic       ram_re,
    output port_slot_t ram_raddr,
    output logic       accept,
    output logic       withdraw,
    output port_slot_t pres_idx_q,
    output logic       pick_any,
    output entry_vec_t pick_vec,
    output logic       pick_may,
    output logic       pick_take,
    output logic       pick_new,
    // R
    input  entry_vec_t data_hit,
    input  axi_resp_e  data_resp,
    input  logic       r_take,
    input  logic       r_line_done,
    input  port_slot_t r_line_idx,
    output r_start_t   r_start,
    output entry_vec_t r_leave_vec,
    // B
    input  logic       b_take,
    output b_start_t   b_start,
    output entry_vec_t b_leave_vec,
    output port_slot_t b_idx
);

  localparam int unsigned Entries = PortOutstanding;

  // ===========================================================================
  // Presentation pick
  // ===========================================================================
  logic       pres_valid_q;
  port_req_t  pres_req_q;
  entry_vec_t eligible_vec;
  entry_vec_t replay_vec;
  entry_vec_t urgent_vec;
  entry_vec_t cand_vec;
  logic       pres_load;
  port_slot_t pick_idx;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      eligible_vec[e] = (ent_q[e].state == EntWait) && !ent_q[e].line_wait &&
                        (!slot_need_vec[e] || (head_vec[e] ? pick_head_ok : pick_other_ok));
      replay_vec[e] = eligible_vec[e] && ent_q[e].replay;
      urgent_vec[e] = replay_vec[e] && (ent_q[e].urgent || urge_vec[e]);
    end
    cand_vec = (|urgent_vec) ? urgent_vec : (|replay_vec) ? replay_vec : eligible_vec;
    for (int unsigned e = 0; e < Entries; e++) begin
      pick_vec[e] = cand_vec[e] && !(|(cand_vec & older_q[e]));
    end
  end

  // A held non-replay request gives way to a replay, because the tracker
  // waiting for that replay may hold the credit the held request needs. Any
  // held request gives way to a replay that a parked snoop waits for.
  assign accept    = pres_valid_q && arb_port_req_ready;
  assign withdraw  = pres_valid_q && !arb_port_req_ready &&
                     ((!pres_req_q.replay && (|replay_vec)) ||
                      (!pres_req_q.urgent && (|urgent_vec)));
  assign pres_load = !pres_valid_q || arb_port_req_ready || withdraw;
  assign pick_any  = pres_load && (|cand_vec);
  assign pick_idx  = entry_encode(pick_vec);
  assign pick_take = pick_any && (|(pick_vec & slot_need_vec));

  // The slot grants of completions and merge wakes count a slot for the pick
  // whenever an eligible entry needs one, so they never wait on the age pick
  assign pick_may  = pres_load && (|(eligible_vec & slot_need_vec));
  assign pick_new  = pres_load && !(|cand_vec) && rd_alloc_valid && rd_alloc.line_req &&
                     !new_hold && new_grant;

  assign ram_re    = pick_any;
  assign ram_raddr = pick_idx;

  // ===========================================================================
  // R line pick
  // ===========================================================================
  // The oldest complete line is found from registers alone. A line whose data
  // completion arrives this cycle starts only when no complete line waits. Its
  // fields are then selected by the slot compare of that completion, so the
  // select lies on the path from the completion input to the R registers.
  entry_vec_t r_open_vec;
  entry_vec_t r_ready_vec;
  entry_vec_t r_oldest_vec;
  entry_vec_t r_data_vec;
  entry_vec_t r_sel_vec;
  entry_vec_t r_pick_vec;
  entry_vec_t one_beat_vec;
  logic       r_any_ready;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      r_open_vec[e]   = ent_q[e].uses_r && !ent_q[e].r_sent && !ent_q[e].r_wait &&
                        !ent_q[e].slot_wait;
      r_ready_vec[e]  = r_open_vec[e] && (ent_q[e].state == EntComplete);
      one_beat_vec[e] = (ent_q[e].seg.beats == beat_count_t'(1));
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      r_oldest_vec[e] = r_ready_vec[e] && !(|(r_ready_vec & older_q[e]));
    end
  end

  assign r_any_ready = |r_ready_vec;
  assign r_data_vec  = r_open_vec & data_hit;
  assign r_sel_vec   = r_any_ready ? r_oldest_vec : r_data_vec;
  assign r_pick_vec  = r_take ? r_sel_vec : '0;
  assign r_leave_vec = (r_line_done ? entry_vec_t'(1) << r_line_idx : '0) |
                       (r_pick_vec & one_beat_vec);

  // Start fields as a one-hot select
  always_comb begin
    r_start_t line;
    logic     has_slot;
    line     = '0;
    has_slot = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      r_start_t cur;
      cur      = '0;
      cur.idx  = port_slot_t'(e);
      cur.slot = ent_q[e].slot;
      cur.resp = ent_q[e].resp;
      cur.seg  = ent_q[e].seg;
      line     = r_start_t'(line | (r_sel_vec[e] ? cur : '0));
      has_slot |= r_sel_vec[e] && ent_q[e].has_slot;
    end
    r_start       = line;
    r_start.valid = |r_pick_vec;
    if (!r_any_ready) begin
      r_start.src  = RSrcData;
      r_start.resp = resp_merge(line.resp, data_resp);
    end else if (has_slot) begin
      r_start.src = RSrcSlot;
    end else begin
      r_start.src = RSrcZero;
    end
  end

  // ===========================================================================
  // B pick
  // ===========================================================================
  entry_vec_t b_cand_vec;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      b_cand_vec[e] = (ent_q[e].state == EntComplete) && ent_q[e].uses_b && !ent_q[e].b_sent &&
                      !ent_q[e].b_wait && ent_q[e].split_done && !follower_of_vec[e];
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      b_leave_vec[e] = b_take && b_cand_vec[e] && !(|(b_cand_vec & older_q[e]));
    end
  end

  assign b_idx = entry_encode(b_leave_vec);

  always_comb begin
    b_start       = '0;
    b_start.valid = |b_leave_vec;
    b_start.idx   = b_idx;
    b_start.id    = ent_q[b_idx].seg.id;
    b_start.resp  = ent_q[b_idx].resp;
    b_start.lines = ent_q[b_idx].b_lines;
  end

  // ===========================================================================
  // Presentation register
  // ===========================================================================
  port_req_t pick_req;
  port_req_t pres_req_d;

  // Picked entry as a one-hot select, so the fields wait only on the pick vector
  always_comb begin
    pick_req = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      port_req_t cur;
      cur             = '0;
      cur.kind        = ent_q[e].kind;
      cur.addr        = ent_q[e].addr;
      cur.alloc       = ent_q[e].alloc;
      cur.full        = ent_q[e].full;
      cur.amo         = ent_q[e].amo;
      cur.slot        = port_slot_t'(e);
      cur.replay      = ent_q[e].replay;
      cur.urgent      = ent_q[e].urgent || urge_vec[e] || urge_now_vec[e];
      cur.trk         = ent_q[e].trk;
      cur.both_groups = ent_q[e].both_groups;
      pick_req        = port_req_t'(pick_req | (pick_vec[e] ? cur : '0));
    end
  end

  logic pres_urge;

  assign pres_urge = urge_vec[pres_idx_q] || urge_now_vec[pres_idx_q];

  always_comb begin
    pres_req_d = pres_req_q;
    if (pres_urge) begin
      pres_req_d.urgent = 1'b1;
    end
    if (pick_any) begin
      pres_req_d = pick_req;
    end else if (pick_new) begin
      pres_req_d       = '0;
      pres_req_d.kind  = OpRead;
      pres_req_d.addr  = rd_alloc.addr;
      pres_req_d.alloc = rd_alloc.alloc;
      pres_req_d.slot  = rd_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pres_valid_q <= 1'b0;
      pres_idx_q   <= '0;
      pres_req_q   <= '0;
    end else begin
      if (pres_load) begin
        pres_valid_q <= pick_any || pick_new;
      end
      if (pick_any || pick_new) begin
        pres_idx_q <= pick_any ? pick_idx : rd_idx;
      end
      if (pick_any || pick_new || pres_urge) begin
        pres_req_q <= pres_req_d;
      end
    end
  end

  // A port with an eligible request that needs a credit keeps its place in
  // the credit order while its replays are presented ahead of that request
  logic credit_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_wait_q <= 1'b0;
    end else begin
      credit_wait_q <= |(eligible_vec & ~replay_vec);
    end
  end

  always_comb begin
    port_arb_req             = pres_req_q;
    port_arb_req.credit_wait = credit_wait_q;
  end

  assign port_arb_req_valid = pres_valid_q;

endmodule

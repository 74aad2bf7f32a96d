// -----------------------------------------------------------------------------
// dh_arb_req_chk.sv : assertions for the request stage
// -----------------------------------------------------------------------------
module dh_arb_req_chk #(
    parameter int unsigned EntryWidth = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic [EntryWidth-1:0] in_entry,
    input logic                  in_credit,
    input logic                  in_ready,
    input logic                  head_valid,
    input logic [EntryWidth-1:0] head_entry,
    input logic                  head_credit,
    input logic                  head_permit,
    input logic                  head_take,
    input logic                  stage_credit,
    input logic                  spare_valid,
    input logic                  spare_credit,
    input logic [EntryWidth-1:0] spare_entry,
    input logic                  aside_valid,
    input logic                  aside_credit,
    input logic [EntryWidth-1:0] aside_entry,
    input logic [           2:0] head_sel,
    input logic [           2:0] spare_sel,
    input logic [           2:0] aside_sel
);

  typedef logic [EntryWidth-1:0] entry_t;

  typedef struct packed {
    logic   credit;
    entry_t entry;
  } slot_t;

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
  // Accepted entries in arrival order
  // ===========================================================================
  // The stage may swap its entries, so the shadow is compared as a set
  logic        accept;
  slot_t       head;
  slot_t       spare;
  slot_t       aside;
  logic  [2:0] shadow_valid_q;
  slot_t [2:0] shadow_q;
  logic  [2:0] kept_valid;
  slot_t [2:0] kept;
  logic  [1:0] kept_count;
  logic  [1:0] stage_count;
  logic  [1:0] shadow_count;
  logic        stage_free;
  logic        shadow_credit;

  assign accept = in_valid && in_ready;
  assign head   = '{credit: head_credit, entry: head_entry};
  assign spare  = '{credit: spare_credit, entry: spare_entry};
  assign aside  = '{credit: aside_credit, entry: aside_entry};

  // a pick removes the oldest shadow entry equal to the head
  always_comb begin
    logic found;
    kept_valid = '0;
    kept       = shadow_q;
    kept_count = '0;
    found      = !head_take;
    for (int k = 0; k < 3; k++) begin
      if (shadow_valid_q[k]) begin
        if (!found && (shadow_q[k] == head)) begin
          found = 1'b1;
        end else begin
          kept[kept_count]       = shadow_q[k];
          kept_valid[kept_count] = 1'b1;
          kept_count             = kept_count + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q <= kept_valid;
      if (accept) begin
        shadow_valid_q[kept_count] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    shadow_q <= kept;
    if (accept) begin
      shadow_q[kept_count] <= '{credit: in_credit, entry: in_entry};
    end
  end

  assign stage_count  = 2'(head_valid) + 2'(spare_valid) + 2'(aside_valid);
  assign shadow_count = 2'(shadow_valid_q[0]) + 2'(shadow_valid_q[1]) + 2'(shadow_valid_q[2]);
  assign stage_free   = (head_valid && !head_credit) || (spare_valid && !spare_credit) ||
                        aside_valid;

  always_comb begin
    shadow_credit = 1'b0;
    for (int k = 0; k < 3; k++) begin
      shadow_credit |= shadow_valid_q[k] && shadow_q[k].credit;
    end
  end

  // ===========================================================================
  // No request lost or duplicated
  // ===========================================================================
  a_shadow_packed :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   (!shadow_valid_q[1] || shadow_valid_q[0]) &&
                   (!shadow_valid_q[2] || shadow_valid_q[1]))
  else $error("dh_arb_req: shadow out of order");

  a_spare_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) spare_valid |-> head_valid)
  else $error("dh_arb_req: spare without a head");

  a_aside_behind_spare :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) aside_valid |-> spare_valid)
  else $error("dh_arb_req: aside entry without a spare");

  // Each held entry names a slot of its own
  a_slot_selects :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) (!head_valid || $onehot(
      head_sel
  )) && (!spare_valid || $onehot(
      spare_sel
  )) && (!aside_valid || $onehot(
      aside_sel
  )) && (!spare_valid || (head_sel & spare_sel) == '0) &&
      (!aside_valid || ((head_sel | spare_sel) & aside_sel) == '0))
  else $error("dh_arb_req: held entries share a slot");

  a_stage_count :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) stage_count == shadow_count)
  else $error("dh_arb_req: request lost or duplicated");

  a_accept_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) accept |-> !kept_valid[2])
  else $error("dh_arb_req: accepted into a full stage");

  a_stage_entries :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) stage_count == 2'd1 |-> head == shadow_q[0])
  else $error("dh_arb_req: head is not the accepted request");

  a_stage_pair :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   stage_count == 2'd2 |->
                   (head == shadow_q[0] && spare == shadow_q[1]) ||
                   (head == shadow_q[1] && spare == shadow_q[0]))
  else $error("dh_arb_req: stage entries are not the accepted requests");

  a_stage_triple :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   stage_count == 2'd3 |->
                   (head == shadow_q[0] && spare == shadow_q[1] && aside == shadow_q[2]) ||
                   (head == shadow_q[0] && spare == shadow_q[2] && aside == shadow_q[1]) ||
                   (head == shadow_q[1] && spare == shadow_q[0] && aside == shadow_q[2]) ||
                   (head == shadow_q[1] && spare == shadow_q[2] && aside == shadow_q[0]) ||
                   (head == shadow_q[2] && spare == shadow_q[0] && aside == shadow_q[1]) ||
                   (head == shadow_q[2] && spare == shadow_q[1] && aside == shadow_q[0]))
  else $error("dh_arb_req: stage entries are not the accepted requests");

  a_credit_behind_permit :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   accept && head_valid && head_credit && in_credit |-> head_permit)
  else $error("dh_arb_req: credit request taken behind a head without a permit");

  // A replay refused only behind an entry that needs no credit is picked
  // without one, so no replay waits for a credit
  a_replay_room :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   in_valid && !in_credit && !in_ready |-> stage_free)
  else $error("dh_arb_req: replay refused behind credit requests only");

  // A port waits for a credit while any request it has handed over needs one,
  // wherever the request sits in the stage
  a_stage_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) stage_credit == shadow_credit)
  else $error("dh_arb_req: credit need of the stage differs from its requests");

endmodule

bind dh_arb_req dh_arb_req_chk #(
    .EntryWidth($bits(entry_t))
) u_req_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_entry    (in_entry),
    .in_credit   (in_credit),
    .in_ready    (in_ready),
    .head_valid  (head_valid),
    .head_entry  (head_entry),
    .head_credit (head_credit),
    .head_permit (head_permit),
    .head_take   (head_take),
    .stage_credit(stage_credit),
    .spare_valid (spare_valid_q),
    .spare_credit(spare_slot.credit),
    .spare_entry (spare_slot.entry),
    .aside_valid (aside_valid_q),
    .aside_credit(aside_slot.credit),
    .aside_entry (aside_slot.entry),
    .head_sel    (head_sel_q),
    .spare_sel   (spare_sel_q),
    .aside_sel   (aside_sel_q)
);

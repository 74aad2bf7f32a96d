// -----------------------------------------------------------------------------
// dh_arb_req_formal.sv : request stage proof wrapper
// -----------------------------------------------------------------------------
module dh_arb_req_formal #(
    parameter int unsigned EntryWidth = 3
) (
    input logic                  clk,
    input logic                  in_valid,
    input logic [EntryWidth-1:0] in_entry,
    input logic                  in_credit,
    input logic                  in_urgent,
    input logic                  head_permit,
    input logic                  head_take,
    input logic                  head_urge,
    input logic                  spare_urge,
    input logic                  aside_urge
);

  typedef logic [EntryWidth-1:0] entry_t;

  typedef struct packed {
    logic   credit;
    entry_t entry;
  } slot_t;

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
  // Unit
  // ===========================================================================
  logic   in_ready;
  logic   head_valid;
  entry_t head_entry;
  logic   head_credit;
  logic   head_urgent;
  logic   stage_credit;
  logic   spare_valid;
  entry_t spare_entry;
  logic   aside_valid;
  entry_t aside_entry;

  dh_arb_req #(
      .entry_t(entry_t)
  ) u_req (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_entry   (in_entry),
      .in_credit  (in_credit),
      .in_urgent  (in_urgent),
      .in_ready   (in_ready),
      .head_valid (head_valid),
      .head_entry (head_entry),
      .head_credit(head_credit),
      .head_urgent(head_urgent),
      .head_permit(head_permit),
      .head_take  (head_take),
      .stage_credit(stage_credit),
      .spare_valid(spare_valid),
      .spare_entry(spare_entry),
      .aside_valid(aside_valid),
      .aside_entry(aside_entry),
      .head_urge  (head_urge),
      .spare_urge (spare_urge),
      .aside_urge (aside_urge)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    if (!reset_q) begin
      a_take_valid_head : assume (!head_take || head_valid);
      a_take_with_permit : assume (!(head_take && head_credit) || head_permit);
    end
  end

  // ===========================================================================
  // Accepted entries in arrival order
  // ===========================================================================
  // The stage may swap its entries, so the shadow is compared as a set. The
  // payload is free and the control never looks at it, so any loss or
  // duplicate shows up with distinct payloads.
  logic            accept;
  slot_t           head;
  slot_t           spare;
  slot_t           aside;
  logic  [2:0]     shadow_valid_q;
  slot_t [2:0]     shadow_q;
  logic  [2:0]     kept_valid;
  slot_t [2:0]     kept;
  logic  [1:0]     kept_count;
  logic  [1:0]     stage_count;
  logic  [1:0]     shadow_count;
  logic            stage_free;
  logic            shadow_credit;

  assign accept      = in_valid && in_ready;
  assign head        = '{credit: head_credit, entry: head_entry};
  assign spare       = '{credit: u_req.spare_slot.credit, entry: spare_entry};
  assign aside       = '{credit: u_req.aside_slot.credit, entry: aside_entry};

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

  always_ff @(posedge clk) begin
    if (reset_q) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q <= kept_valid;
      shadow_q       <= kept;
      if (accept) begin
        shadow_valid_q[kept_count] <= 1'b1;
        shadow_q[kept_count]       <= '{credit: in_credit, entry: in_entry};
      end
    end
  end

  assign stage_count  = 2'(head_valid) + 2'(spare_valid) + 2'(aside_valid);
  assign shadow_count = 2'(shadow_valid_q[0]) + 2'(shadow_valid_q[1]) + 2'(shadow_valid_q[2]);
  assign stage_free   = (head_valid && !head_credit) || (spare_valid && !spare.credit) ||
                        aside_valid;

  always_comb begin
    shadow_credit = 1'b0;
    for (int k = 0; k < 3; k++) begin
      shadow_credit |= shadow_valid_q[k] && shadow_q[k].credit;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!reset_q) begin
      a_shadow_packed :
      assert ((!shadow_valid_q[1] || shadow_valid_q[0]) && (!shadow_valid_q[2] || shadow_valid_q[1]));
      a_spare_behind_head : assert (!spare_valid || head_valid);
      a_aside_behind_spare : assert (!aside_valid || spare_valid);
      a_stage_count : assert (stage_count == shadow_count);
      a_accept_has_room : assert (!accept || !kept_valid[2]);
      if (stage_count == 2'd1) begin
        a_stage_entries : assert (head == shadow_q[0]);
      end
      if (stage_count == 2'd2) begin
        a_stage_pair :
        assert (((head == shadow_q[0]) && (spare == shadow_q[1])) ||
                ((head == shadow_q[1]) && (spare == shadow_q[0])));
      end
      if (stage_count == 2'd3) begin
        a_stage_triple :
        assert (((head == shadow_q[0]) && (spare == shadow_q[1]) && (aside == shadow_q[2])) ||
                ((head == shadow_q[0]) && (spare == shadow_q[2]) && (aside == shadow_q[1])) ||
                ((head == shadow_q[1]) && (spare == shadow_q[0]) && (aside == shadow_q[2])) ||
                ((head == shadow_q[1]) && (spare == shadow_q[2]) && (aside == shadow_q[0])) ||
                ((head == shadow_q[2]) && (spare == shadow_q[0]) && (aside == shadow_q[1])) ||
                ((head == shadow_q[2]) && (spare == shadow_q[1]) && (aside == shadow_q[0])));
      end
      if (accept && head_valid && head_credit && in_credit) begin
        a_credit_behind_permit : assert (head_permit);
      end
      if (in_valid && !in_credit && !in_ready) begin
        a_replay_room : assert (stage_free);
      end
      a_stage_credit : assert (stage_credit == shadow_credit);
    end
  end

endmodule

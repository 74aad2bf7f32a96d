// -----------------------------------------------------------------------------
// dh_arb_req.sv : registered request stage with a replay entry
// -----------------------------------------------------------------------------
module dh_arb_req
  import dh_pkg::*;
  import dh_arb_pkg::*;
#(
    parameter type entry_t = port_entry_t
) (
    input  logic   clk,
    input  logic   rst_n,
    // source
    input  logic   in_valid,
    input  entry_t in_entry,
    input  logic   in_credit,
    input  logic   in_urgent,
    output logic   in_ready,
    // head entry, offered to the banks
    output logic   head_valid,
    output entry_t head_entry,
    output logic   head_credit,
    output logic   head_urgent,
    input  logic   head_permit,
    input  logic   head_take,
    // any held entry needs a credit
    output logic   stage_credit,
    // held entries, and the flags that make them urgent
    output logic   spare_valid,
    output entry_t spare_entry,
    output logic   aside_valid,
    output entry_t aside_entry,
    input  logic   head_urge,
    input  logic   spare_urge,
    input  logic   aside_urge
);

  localparam int unsigned NumSlots = 3;

  typedef struct packed {
    logic   credit;
    logic   urgent;
    entry_t entry;
  } slot_t;

  typedef logic [NumSlots-1:0] slot_sel_t;

  // ===========================================================================
  // Entries
  // ===========================================================================
  // A second request that needs a credit is taken only behind a head that
  // holds a permit. A head waiting for a credit must never block the replay or
  // tracker write that frees one, so such an operation is still accepted
  // behind it and then swapped to the head. The permit can be dropped while a
  // second credit request sits in the spare, so a third entry, the aside,
  // takes the replay then. The aside goes to the head ahead of the spare, and
  // the head it displaces waits in the aside, which keeps the two credit
  // requests in order. A source that ties in_credit low gets a plain head and
  // spare stage.
  //
  // An urgent operation (a replay that a parked snoop waits for) takes the
  // head in the same way from a head that is not urgent, whether or not that
  // head waits for a credit, so it never waits for the port's other requests
  // to be picked in their banks. An entry already held becomes urgent when a
  // snoop parks on its tracker.
  //
  // Entries stay in the slot they were accepted into, and the head, spare
  // and aside are one-hot selects of those slots. A pick or swap then moves
  // only the selects, so the wide payload loads only with an accept and
  // stays off the bank pick.
  slot_t     slot_q      [NumSlots];
  slot_sel_t head_sel_q;
  slot_sel_t spare_sel_q;
  slot_sel_t aside_sel_q;
  slot_sel_t slot_busy;
  slot_sel_t slot_free;
  slot_sel_t slot_urge;
  logic      head_valid_q;
  logic      spare_valid_q;
  logic      aside_valid_q;
  slot_t     head_slot;
  slot_t     spare_slot;
  slot_t     aside_slot;
  logic      head_urgent_cur;
  logic      spare_urgent_cur;
  logic      aside_urgent_cur;
  logic      head_waits;
  logic      head_yields;
  logic      aside_open;
  logic      accept;
  logic      accept_main;
  logic      accept_aside;
  logic      swap;
  logic      aside_swap;
  logic      head_load;
  logic      spare_load;
  logic      aside_load;
  logic      spare_from_head;

  // Held entries by their selects
  always_comb begin
    head_slot  = '0;
    spare_slot = '0;
    aside_slot = '0;
    for (int s = 0; s < NumSlots; s++) begin
      head_slot  = head_slot | (head_sel_q[s] ? slot_q[s] : '0);
      spare_slot = spare_slot | (spare_sel_q[s] ? slot_q[s] : '0);
      aside_slot = aside_slot | (aside_sel_q[s] ? slot_q[s] : '0);
    end
    slot_busy = (head_valid_q ? head_sel_q : '0) | (spare_valid_q ? spare_sel_q : '0) |
                (aside_valid_q ? aside_sel_q : '0);
    slot_free = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        slot_free = slot_sel_t'(1) << s;
      end
    end
  end

  assign head_urgent_cur  = head_slot.urgent || head_urge;
  assign spare_urgent_cur = spare_slot.urgent || spare_urge;
  assign aside_urgent_cur = aside_slot.urgent || aside_urge;

  assign head_waits      = head_valid_q && head_slot.credit;
  assign head_yields     = head_valid_q && !head_urgent_cur;
  assign spare_from_head = spare_valid_q && !spare_slot.credit && !aside_valid_q &&
                           (head_waits || (spare_urgent_cur && head_yields));
  assign aside_open      = !aside_valid_q && spare_valid_q &&
                           ((spare_slot.credit && head_waits) ||
                            (in_urgent && head_yields && !spare_from_head));
  assign in_ready        = spare_valid_q ? (aside_open && !in_credit) :
                                           !(head_waits && in_credit && !head_permit);
  assign accept          = in_valid && in_ready;
  assign accept_main     = accept && !spare_valid_q;
  assign accept_aside    = accept && spare_valid_q;

  assign swap            = spare_from_head && !head_take;
  assign aside_swap      = aside_valid_q && (head_waits || (aside_urgent_cur && head_yields)) &&
                           !head_take;
  assign head_load       = head_take || swap || aside_swap || (!head_valid_q && accept_main);
  assign spare_load      = swap || (head_valid_q && !head_take && accept_main);
  assign aside_load      = aside_swap || (accept_aside && !head_take);

  // Selects
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      aside_valid_q <= 1'b0;
      head_sel_q    <= slot_sel_t'(1);
      spare_sel_q   <= slot_sel_t'(2);
      aside_sel_q   <= slot_sel_t'(4);
    end else begin
      if (head_load) begin
        head_valid_q <= spare_valid_q || accept;
        head_sel_q   <= aside_valid_q ? aside_sel_q :
                        (spare_valid_q && !accept_aside) ? spare_sel_q : slot_free;
      end
      if (head_take || spare_load) begin
        spare_valid_q <= spare_load || (spare_valid_q && (aside_valid_q || accept_aside));
      end
      if (spare_load) begin
        spare_sel_q <= spare_from_head ? head_sel_q : slot_free;
      end
      if (head_take || aside_load) begin
        aside_valid_q <= aside_load;
      end
      if (aside_load) begin
        aside_sel_q <= aside_valid_q ? head_sel_q : slot_free;
      end
    end
  end

  // An accept fills the free slot, and an urge marks the slot it names
  always_comb begin
    slot_urge = ((head_valid_q && head_urge) ? head_sel_q : '0) |
                ((spare_valid_q && spare_urge) ? spare_sel_q : '0) |
                ((aside_valid_q && aside_urge) ? aside_sel_q : '0);
  end

  // Payload flops load only with an accept; the selects above are reset
  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (accept && slot_free[s]) begin
        slot_q[s] <= '{credit: in_credit, urgent: in_urgent, entry: in_entry};
      end else if (slot_urge[s]) begin
        slot_q[s].urgent <= 1'b1;
      end
    end
  end

  assign stage_credit = (head_valid_q && head_slot.credit) ||
                        (spare_valid_q && spare_slot.credit) ||
                        (aside_valid_q && aside_slot.credit);
  assign head_valid   = head_valid_q;
  assign head_entry   = head_slot.entry;
  assign head_credit  = head_slot.credit;
  assign head_urgent  = head_urgent_cur;
  assign spare_valid  = spare_valid_q;
  assign spare_entry  = spare_slot.entry;
  assign aside_valid  = aside_valid_q;
  assign aside_entry  = aside_slot.entry;

endmodule

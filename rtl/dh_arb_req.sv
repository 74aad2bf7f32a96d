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

  typedef struct packed {
    logic   credit;
    logic   urgent;
    entry_t entry;
  } slot_t;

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
  logic  head_valid_q;
  slot_t head_q;
  slot_t head_cur;
  logic  spare_valid_q;
  slot_t spare_q;
  slot_t spare_cur;
  logic  aside_valid_q;
  slot_t aside_q;
  slot_t aside_cur;
  slot_t incoming;
  logic  head_waits;
  logic  head_yields;
  logic  aside_open;
  logic  accept;
  logic  accept_main;
  logic  accept_aside;
  logic  swap;
  logic  aside_swap;
  logic  head_load;
  logic  spare_load;
  logic  aside_load;
  logic  spare_from_head;

  always_comb begin
    head_cur         = head_q;
    head_cur.urgent  = head_q.urgent || head_urge;
    spare_cur        = spare_q;
    spare_cur.urgent = spare_q.urgent || spare_urge;
    aside_cur        = aside_q;
    aside_cur.urgent = aside_q.urgent || aside_urge;
  end

  assign incoming        = '{credit: in_credit, urgent: in_urgent, entry: in_entry};
  assign head_waits      = head_valid_q && head_q.credit;
  assign head_yields     = head_valid_q && !head_cur.urgent;
  assign spare_from_head = spare_valid_q && !spare_q.credit && !aside_valid_q &&
                           (head_waits || (spare_cur.urgent && head_yields));
  assign aside_open      = !aside_valid_q && spare_valid_q &&
                           ((spare_q.credit && head_waits) ||
                            (in_urgent && head_yields && !spare_from_head));
  assign in_ready        = spare_valid_q ? (aside_open && !in_credit) :
                                           !(head_waits && in_credit && !head_permit);
  assign accept          = in_valid && in_ready;
  assign accept_main     = accept && !spare_valid_q;
  assign accept_aside    = accept && spare_valid_q;

  assign swap            = spare_from_head && !head_take;
  assign aside_swap      = aside_valid_q && (head_waits || (aside_cur.urgent && head_yields)) &&
                           !head_take;
  assign head_load       = head_take || swap || aside_swap || (!head_valid_q && accept_main);
  assign spare_load      = swap || (head_valid_q && !head_take && accept_main);
  assign aside_load      = aside_swap || (accept_aside && !head_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      aside_valid_q <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid_q <= spare_valid_q || accept;
      end
      if (head_take || spare_load) begin
        spare_valid_q <= spare_load || (spare_valid_q && (aside_valid_q || accept_aside));
      end
      if (head_take || aside_load) begin
        aside_valid_q <= aside_load;
      end
    end
  end

  // Payload flops load only with their valid set; valid above is reset
  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= aside_valid_q ? aside_cur : (spare_valid_q && !accept_aside) ? spare_cur : incoming;
    end else if (head_urge) begin
      head_q.urgent <= 1'b1;
    end
    if (spare_load) begin
      spare_q <= spare_from_head ? head_cur : incoming;
    end else if (spare_urge) begin
      spare_q.urgent <= 1'b1;
    end
    if (aside_load) begin
      aside_q <= aside_valid_q ? head_cur : incoming;
    end else if (aside_urge) begin
      aside_q.urgent <= 1'b1;
    end
  end

  assign stage_credit = (head_valid_q && head_q.credit) || (spare_valid_q && spare_q.credit) ||
                        (aside_valid_q && aside_q.credit);
  assign head_valid  = head_valid_q;
  assign head_entry  = head_q.entry;
  assign head_credit = head_q.credit;
  assign head_urgent = head_cur.urgent;
  assign spare_valid = spare_valid_q;
  assign spare_entry = spare_q.entry;
  assign aside_valid = aside_valid_q;
  assign aside_entry = aside_q.entry;

endmodule

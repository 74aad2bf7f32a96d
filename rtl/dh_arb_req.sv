// -----------------------------------------------------------------------------
// dh_arb_req.sv : two-entry registered request stage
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
    output logic   in_ready,
    // head entry, offered to the banks
    output logic   head_valid,
    output entry_t head_entry,
    output logic   head_credit,
    input  logic   head_permit,
    input  logic   head_take
);

  typedef struct packed {
    logic   credit;
    entry_t entry;
  } slot_t;

  // ===========================================================================
  // Entries
  // ===========================================================================
  // A second request that needs a credit is taken only behind a head that
  // holds a permit, which it keeps until it is picked. A head waiting for a
  // credit must never block the replay or tracker write that frees one, so
  // such an operation is still accepted behind it and then swapped to the head.
  // A source that ties in_credit low gets a plain head and spare stage.
  logic  head_valid_q;
  slot_t head_q;
  logic  spare_valid_q;
  slot_t spare_q;
  slot_t incoming;
  logic  head_waits;
  logic  accept;
  logic  swap;
  logic  head_load;
  logic  spare_load;
  logic  spare_from_head;

  assign incoming        = '{credit: in_credit, entry: in_entry};
  assign head_waits      = head_valid_q && head_q.credit;
  assign in_ready        = !spare_valid_q && !(head_waits && in_credit && !head_permit);
  assign accept          = in_valid && in_ready;

  assign spare_from_head = spare_valid_q && head_waits && !spare_q.credit;
  assign swap            = spare_from_head && !head_take;
  assign head_load       = head_take || swap || (!head_valid_q && accept);
  assign spare_load      = swap || (head_valid_q && !head_take && accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid_q <= spare_valid_q || accept;
      end
      if (head_take || spare_load) begin
        spare_valid_q <= spare_load;
      end
    end
  end

  // Payload flops load only with their valid set; valid above is reset
  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= spare_valid_q ? spare_q : incoming;
    end
    if (spare_load) begin
      spare_q <= spare_from_head ? head_q : incoming;
    end
  end

  assign head_valid  = head_valid_q;
  assign head_entry  = head_q.entry;
  assign head_credit = head_q.credit;

endmodule

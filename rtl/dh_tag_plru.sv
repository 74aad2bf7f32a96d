// -----------------------------------------------------------------------------
// dh_tag_plru.sv : victim pick, invalid first then masked tree PLRU
// -----------------------------------------------------------------------------
module dh_tag_plru
  import dh_pkg::*;
(
    input  way_mask_t       allowed,
    input  way_mask_t       way_valid,
    input  logic      [6:0] plru,
    output logic            victim_found,
    output way_idx_t        victim_way
);

  // Node 0 is the root, nodes 1 and 2 the halves, nodes 3 to 6 the pairs.
  // A node bit of 0 points the victim to its lower subtree.
  way_mask_t       invalid;
  logic            upper_half;
  logic            upper_pair;
  logic            upper_way;
  logic      [3:0] half_allowed;
  logic      [1:0] pair_allowed;
  logic      [2:0] pair_node;

  assign invalid      = allowed & ~way_valid;
  assign victim_found = |allowed;

  always_comb begin
    upper_half   = plru[0] ? |allowed[7:4] : ~|allowed[3:0];
    half_allowed = upper_half ? allowed[7:4] : allowed[3:0];
    upper_pair   = (upper_half ? plru[2] : plru[1]) ? |half_allowed[3:2] : ~|half_allowed[1:0];
    pair_allowed = upper_pair ? half_allowed[3:2] : half_allowed[1:0];
    pair_node    = 3'd3 + {1'b0, upper_half, upper_pair};
    upper_way    = plru[pair_node] ? pair_allowed[1] : ~pair_allowed[0];
    victim_way   = {upper_half, upper_pair, upper_way};
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (invalid[w]) begin
        victim_way = way_idx_t'(w);
      end
    end
  end

endmodule

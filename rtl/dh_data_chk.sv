// -----------------------------------------------------------------------------
// dh_data_chk.sv : data bank assertions
// -----------------------------------------------------------------------------
// A checker looks at a few fields of each bus
/* verilator lint_off UNUSEDSIGNAL */
module dh_data_chk
  import dh_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input data_op_t                       tag_data_op_t2,
    input fill_write_t                    mshr_data_fill_f2,
    input line_strb_t                     wstrb_t2_q,
    input logic        [NumWayGroups-1:0] group_t2_access,
    input logic        [NumWayGroups-1:0] group_fill_access,
    input logic        [NumWayGroups-1:0] group_d5_access,
    input logic                           stage_d3_valid,
    input logic                           ue_d3_q,
    input logic                           write_d5_valid,
    input port_cpl_t                      data_port_cpl_d4,
    input evict_line_t                    data_evict_line_d4
);

  // Assertions are gated by a flop of the reset so that rst_n stays a pure
  // asynchronous reset for lint
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!active_q);

  // ===========================================================================
  // Inputs
  // ===========================================================================
  assert property (!$isunknown(tag_data_op_t2.valid))
  else $error("data op valid is unknown");

  assert property (!$isunknown(mshr_data_fill_f2.valid))
  else $error("fill write valid is unknown");

  assert property (tag_data_op_t2.valid |->
                   (tag_data_op_t2.kind inside {DataReadPort, DataWriteFull, DataWriteRmw,
                                                DataAtomic, DataVictim, DataSnoop, DataPull}))
  else $error("data op with an unknown kind");

  assert property ((tag_data_op_t2.valid && (tag_data_op_t2.kind == DataWriteFull)) |->
                   (&wstrb_t2_q))
  else $error("full-line write without every byte strobe");

  assert property ((tag_data_op_t2.valid && (tag_data_op_t2.kind == DataAtomic)) |->
                   (tag_data_op_t2.amo.kind == AmoCompare ? (tag_data_op_t2.amo.size inside {[1:5]})
                                                          : (tag_data_op_t2.amo.size <= 3'd3)))
  else $error("atomic with a size AXI5 does not allow");

  // ===========================================================================
  // RAM port
  // ===========================================================================
  for (genvar group = 0; group < NumWayGroups; group++) begin : gen_group
    assert property ($onehot0(
        {group_t2_access[group], group_fill_access[group], group_d5_access[group]}
    ))
    else $error("two accesses to way group %0d in one cycle", group);
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  assert property ((stage_d3_valid && ue_d3_q) |-> ##2 !write_d5_valid)
  else $error("write after an uncorrectable error");

  assert property (!(data_port_cpl_d4.valid && data_evict_line_d4.valid))
  else $error("one data op gave a completion and an eviction line");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind dh_data_bank dh_data_chk u_data_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .tag_data_op_t2    (tag_data_op_t2),
    .mshr_data_fill_f2 (mshr_data_fill_f2),
    .wstrb_t2_q        (wstrb_t2_q),
    .group_t2_access   (group_t2_access),
    .group_fill_access (group_fill_access),
    .group_d5_access   (group_d5_access),
    .stage_d3_valid    (stage_d3_q.valid),
    .ue_d3_q           (ue_d3_q),
    .write_d5_valid    (write_d5_q.valid),
    .data_port_cpl_d4  (data_port_cpl_d4),
    .data_evict_line_d4(data_evict_line_d4)
);

// -----------------------------------------------------------------------------
// dh_h2drx.sv : H2D response and data receive, protocol checks
// -----------------------------------------------------------------------------
module dh_h2drx
  import dh_pkg::*;
  import dh_mshr_pkg::*;
#(
    parameter int unsigned NumTrackers = DefaultTrackers
) (
    input  logic          clk,
    input  logic          rst_n,
    // host channels
    input  logic          h2d_rsp_valid,
    input  h2d_rsp_t      h2d_rsp,
    output logic          h2d_rsp_credit_return,
    input  logic          h2d_data_valid,
    input  h2d_data_t     h2d_data,
    output logic          h2d_data_credit_return,
    // trackers and eviction entries
    input  trk_status_t   mshr_h2drx_status     [    NumTrackers],
    input  evict_status_t evict_h2drx_status    [NumEvictEntries],
    output trk_go_t       h2drx_mshr_go,
    output trk_data_t     h2drx_mshr_data,
    output line_data_t    h2drx_mshr_data_line,
    output evict_rsp_t    h2drx_evict_rsp,
    output proto_err_t    h2drx_csr_proto
);

  localparam int unsigned RowWidth = unsigned'($clog2(NumTrackers));
  localparam int unsigned IndexWidth = CqidWidth - 1;
  localparam int unsigned CreditWidth = 3;

  // ===========================================================================
  // Credit return
  // ===========================================================================
  // Every message is decoded in its arrival cycle into the output registers,
  // which are the whole input buffer, so each credit returns at once.
  logic [CreditWidth-1:0] rsp_owed_q;
  logic [CreditWidth-1:0] data_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_owed_q             <= CreditWidth'(H2dRspCredits);
      data_owed_q            <= CreditWidth'(H2dDataCredits);
      h2d_rsp_credit_return  <= 1'b0;
      h2d_data_credit_return <= 1'b0;
    end else begin
      h2d_rsp_credit_return <= rsp_owed_q != '0;
      h2d_data_credit_return <= data_owed_q != '0;
      rsp_owed_q <= rsp_owed_q - CreditWidth'(rsp_owed_q != '0) + CreditWidth'(h2d_rsp_valid);
      data_owed_q <= data_owed_q - CreditWidth'(data_owed_q != '0) + CreditWidth'(h2d_data_valid);
    end
  end

  // ===========================================================================
  // Response decode
  // ===========================================================================
  // The tracker and entry status lags the outputs by one cycle, so the GO,
  // data and pull sent in the previous cycle are merged in here.
  cqid_fields_t rsp_cqid;
  cqid_fields_t data_cqid;
  trk_idx_t     rsp_trk;
  trk_idx_t     data_trk;
  evict_idx_t   rsp_evict;
  logic         rsp_trk_range;
  logic         data_trk_range;
  logic         rsp_evict_range;
  logic         rsp_live;
  trk_kind_e    rsp_kind;
  logic         rsp_go_seen;
  logic         rsp_pulled;
  logic         rsp_go_err;
  logic         data_live;
  trk_kind_e    data_kind;
  logic         data_seen;
  logic         evict_live;
  logic         evict_go_seen;
  logic         evict_pulled;
  logic         evict_go_err;
  logic         evict_ended;

  assign rsp_cqid = cqid_fields_t'(h2d_rsp.cqid);
  assign data_cqid = cqid_fields_t'(h2d_data.cqid);
  assign rsp_trk = rsp_cqid.index[TrkIdxWidth-1:0];
  assign data_trk = data_cqid.index[TrkIdxWidth-1:0];
  assign rsp_evict = rsp_cqid.index[EvictIdxWidth-1:0];

  assign rsp_trk_range = rsp_cqid.index < IndexWidth'(NumTrackers);
  assign data_trk_range = data_cqid.index < IndexWidth'(NumTrackers);
  assign rsp_evict_range = rsp_cqid.index < IndexWidth'(NumEvictEntries);

  assign rsp_live = mshr_h2drx_status[rsp_trk[RowWidth-1:0]].live && rsp_trk_range;
  assign rsp_kind = mshr_h2drx_status[rsp_trk[RowWidth-1:0]].kind;
  assign rsp_go_seen = mshr_h2drx_status[rsp_trk[RowWidth-1:0]].go_seen ||
                       (h2drx_mshr_go.valid && h2drx_mshr_go.trk == rsp_trk);
  assign rsp_pulled = mshr_h2drx_status[rsp_trk[RowWidth-1:0]].pulled ||
                      (h2drx_evict_rsp.valid && h2drx_evict_rsp.to_tracker &&
                       h2drx_evict_rsp.trk == rsp_trk);
  assign rsp_go_err = mshr_h2drx_status[rsp_trk[RowWidth-1:0]].go_err ||
                      (h2drx_mshr_go.valid && h2drx_mshr_go.trk == rsp_trk &&
                       h2drx_mshr_go.state == GoErr);
  assign data_live = mshr_h2drx_status[data_trk[RowWidth-1:0]].live && data_trk_range;
  assign data_kind = mshr_h2drx_status[data_trk[RowWidth-1:0]].kind;
  assign data_seen   = mshr_h2drx_status[data_trk[RowWidth-1:0]].data_seen ||
                       (h2drx_mshr_data.valid && h2drx_mshr_data.trk == data_trk);
  assign evict_live = evict_h2drx_status[rsp_evict].live && rsp_evict_range;
  assign evict_go_seen = evict_h2drx_status[rsp_evict].go_seen ||
                         (h2drx_evict_rsp.valid && !h2drx_evict_rsp.to_tracker &&
                          h2drx_evict_rsp.opcode != H2dWritePull &&
                          h2drx_evict_rsp.evict == rsp_evict);
  assign evict_pulled = evict_h2drx_status[rsp_evict].pulled ||
                        (h2drx_evict_rsp.valid && !h2drx_evict_rsp.to_tracker &&
                         h2drx_evict_rsp.opcode != H2dGo &&
                         h2drx_evict_rsp.evict == rsp_evict);
  assign evict_go_err = evict_h2drx_status[rsp_evict].go_err ||
                        (h2drx_evict_rsp.valid && !h2drx_evict_rsp.to_tracker &&
                         h2drx_evict_rsp.opcode != H2dWritePull &&
                         h2drx_evict_rsp.state == GoErr &&
                         h2drx_evict_rsp.evict == rsp_evict);

  // A GO without a pull ends a clean entry, and GO-Err ends a dirty one, also
  // while the entry still waits for its victim line
  assign evict_ended = evict_go_seen && (!evict_h2drx_status[rsp_evict].dirty || evict_go_err);

  trk_go_t    go_d;
  evict_rsp_t evict_d;
  proto_err_t rsp_err;
  proto_err_t data_err;
  trk_data_t  data_d;

  always_comb begin
    logic has_go;
    logic has_pull;

    has_go             = h2d_rsp.opcode != H2dWritePull;
    has_pull           = h2d_rsp.opcode != H2dGo;

    go_d.valid         = 1'b0;
    go_d.trk           = rsp_trk;
    go_d.state         = h2d_rsp.state;

    evict_d.valid      = 1'b0;
    evict_d.opcode     = h2d_rsp.opcode;
    evict_d.state      = h2d_rsp.state;
    evict_d.to_tracker = rsp_cqid.kind == CqidTracker;
    evict_d.trk        = rsp_trk;
    evict_d.evict      = rsp_evict;
    evict_d.uqid       = h2d_rsp.uqid;

    rsp_err.valid      = 1'b0;
    rsp_err.kind       = ProtoGoIdle;
    rsp_err.cqid       = h2d_rsp.cqid;

    if (h2d_rsp_valid) begin
      if (rsp_cqid.kind == CqidEvict) begin
        // Eviction entry
        if (!evict_live) begin
          rsp_err.valid = 1'b1;
          rsp_err.kind  = has_go ? ProtoGoIdle : ProtoPullIdle;
        end else if (has_go && evict_go_seen) begin
          rsp_err.valid = 1'b1;
          rsp_err.kind  = ProtoGoTwice;
        end else if (has_pull && (evict_pulled || evict_ended)) begin
          rsp_err.valid = 1'b1;
          rsp_err.kind  = ProtoPullIdle;
        end else if (has_go && !(h2d_rsp.state inside {GoI, GoErr})) begin
          rsp_err.valid = 1'b1;
          rsp_err.kind  = ProtoGoState;
        end else begin
          evict_d.valid = 1'b1;
        end
      end else if (!has_pull) begin
        // GO for a tracker
        if (!rsp_live) begin
          rsp_err.valid = 1'b1;
          rsp_err.kind  = ProtoGoIdle;
        end else if (rsp_go_seen) begin
          rsp_err.valid = 1'b1;
          rsp_err.kind  = ProtoGoTwice;
        end else if (!go_allowed(rsp_kind, h2d_rsp.state)) begin
          rsp_err.valid = 1'b1;
          rsp_err.kind  = ProtoGoState;
          if (go_demotes(rsp_kind)) begin
            go_d.valid = 1'b1;
            go_d.state = GoI;
          end
        end else begin
          go_d.valid = 1'b1;
        end
      end else begin
        // WritePull or GO_WritePull for a tracker
        if (!rsp_live) begin
          rsp_err.valid = 1'b1;
          rsp_err.kind  = has_go ? ProtoGoIdle : ProtoPullIdle;
        end else if (!trk_is_write(rsp_kind)) begin
          rsp_err.valid = 1'b1;
          rsp_err.kind  = ProtoPullRead;
        end else if (has_go && rsp_go_seen) begin
          rsp_err.valid = 1'b1;
          rsp_err.kind  = ProtoGoTwice;
        end else if (rsp_pulled || rsp_go_err) begin
          // a second pull, or a pull after GO-Err has ended the write
          rsp_err.valid = 1'b1;
          rsp_err.kind  = ProtoPullIdle;
        end else if (has_go && !go_allowed(rsp_kind, h2d_rsp.state)) begin
          rsp_err.valid = 1'b1;
          rsp_err.kind  = ProtoGoState;
        end else begin
          evict_d.valid = 1'b1;
          go_d.valid    = has_go;
        end
      end
    end
  end

  // ===========================================================================
  // Data decode
  // ===========================================================================
  always_comb begin
    data_d.valid = 1'b0;
    data_d.trk = data_trk;

    data_err.valid = 1'b0;
    data_err.kind = ProtoDataIdle;
    data_err.cqid = h2d_data.cqid;

    if (h2d_data_valid) begin
      if (data_cqid.kind == CqidEvict || !data_live) begin
        data_err.valid = 1'b1;
      end else if (!trk_expects_data(data_kind)) begin
        data_err.valid = 1'b1;
        data_err.kind  = ProtoDataNoData;
      end else if (data_seen) begin
        data_err.valid = 1'b1;
        data_err.kind  = ProtoDataTwice;
      end else begin
        data_d.valid = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h2drx_mshr_go   <= '0;
      h2drx_mshr_data <= '0;
      h2drx_evict_rsp <= '0;
    end else begin
      h2drx_mshr_go   <= go_d;
      h2drx_mshr_data <= data_d;
      h2drx_evict_rsp <= evict_d;
    end
  end

  // ===========================================================================
  // Protocol error report
  // ===========================================================================
  // Errors are registered as decoded and leave one per cycle, the response
  // error first. Only the first error reaches PROTO_ERR_LOG, so a backlog
  // keeps just the fields of its newest error and a count.
  localparam int unsigned ErrOwedWidth = 32;

  proto_err_t              rsp_err_q;
  proto_err_t              data_err_q;
  proto_err_t              err_wait_q;
  logic [ErrOwedWidth-1:0] err_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_err_q  <= '0;
      data_err_q <= '0;
    end else begin
      rsp_err_q  <= rsp_err;
      data_err_q <= data_err;
    end
  end

  // backlog
  // Two errors a cycle against one sent grows the backlog by one a cycle for
  // as long as the host keeps it up. The count is as wide as PROTO_ERR_COUNT
  // and holds at all ones, which it reaches only after that register has
  // saturated, so every error is counted up to the register's own limit.
  logic                    err_owed_any;
  logic                    err_both;
  logic                    err_none;
  logic                    err_wait_en;
  logic                    err_owed_en;
  logic [ErrOwedWidth-1:0] err_owed_d;
  proto_err_t              err_report_d;

  always_comb begin
    err_owed_any = err_owed_q != '0;
    err_both     = rsp_err_q.valid && data_err_q.valid;
    err_none     = !rsp_err_q.valid && !data_err_q.valid;

    err_wait_en  = err_both || (err_owed_any && !err_none);

    err_owed_en  = 1'b0;
    err_owed_d   = err_owed_q;
    if (err_both && err_owed_q != '1) begin
      err_owed_en = 1'b1;
      err_owed_d  = err_owed_q + ErrOwedWidth'(1);
    end else if (err_none && err_owed_any) begin
      err_owed_en = 1'b1;
      err_owed_d  = err_owed_q - ErrOwedWidth'(1);
    end

    if (err_owed_any) begin
      err_report_d = err_wait_q;
    end else if (rsp_err_q.valid) begin
      err_report_d = rsp_err_q;
    end else begin
      err_report_d = data_err_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_wait_q      <= '0;
      err_owed_q      <= '0;
      h2drx_csr_proto <= '0;
    end else begin
      if (err_wait_en) begin
        err_wait_q <= data_err_q.valid ? data_err_q : rsp_err_q;
      end
      if (err_owed_en) begin
        err_owed_q <= err_owed_d;
      end
      h2drx_csr_proto <= err_report_d;
    end
  end

  // The line is loaded on every beat, not on the decoded tracker check, to keep
  // the status lookup off its enables. It is read only with h2drx_mshr_data.valid.
  always_ff @(posedge clk) begin
    if (h2d_data_valid) begin
      h2drx_mshr_data_line <= h2d_data.data;
    end
  end

endmodule

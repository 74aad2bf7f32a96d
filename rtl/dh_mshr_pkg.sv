// -----------------------------------------------------------------------------
// dh_mshr_pkg.sv : tracker table types and request class helpers
// -----------------------------------------------------------------------------
package dh_mshr_pkg;

  import dh_pkg::*;

  // ===========================================================================
  // Tracker table
  // ===========================================================================
  typedef enum logic [1:0] {
    TrkIdle   = 2'd0,
    TrkWait   = 2'd1,
    TrkQueued = 2'd2,
    TrkReplay = 2'd3
  } trk_state_e;

  // Fields written once at allocation and read by the lookup lanes
  typedef struct packed {
    trk_kind_e  kind;
    line_addr_t addr;
    logic       group;
    op_kind_e   primary_kind;
    port_idx_t  port;
    port_slot_t slot;
    part_idx_t  part;
    logic       pull_valid;
  } trk_entry_t;

  // Fields the fill lane reads at F1
  typedef struct packed {
    trk_kind_e  kind;
    line_addr_t addr;
    way_idx_t   way;
    logic       cacheable;
    op_kind_e   primary_kind;
    port_idx_t  port;
    port_slot_t slot;
    part_idx_t  part;
  } fill_fields_t;

  // Host request waiting in its bank queue
  typedef struct packed {
    trk_idx_t   trk;
    trk_kind_e  kind;
    line_addr_t addr;
  } request_entry_t;

  // Tracker that has all it waits for, on its way to a queue
  typedef struct packed {
    logic                 valid;
    trk_idx_t             trk;
    logic                 fill;
    logic                 group;
    logic [BankWidth-1:0] bank;
    logic                 early_credit;
    part_idx_t            part;
  } trk_done_t;

  // Address release and credit of one tracker
  typedef struct packed {
    logic       valid;
    trk_idx_t   trk;
    line_addr_t addr;
    logic       broadcast;
    logic       credit;
    part_idx_t  part;
  } trk_free_t;

  // Fill lane verdict on a tracker at F2. A tracker with merged requests is
  // kept (replay) and may queue a merge wake: the primary read's own wake, or
  // the merged requests sent back after a failed or re-issued primary.
  typedef struct packed {
    logic     valid;
    trk_idx_t trk;
    logic     free;
    logic     replay;
    logic     served;
    logic     wake;
    logic     wake_primary;
  } trk_f2_result_t;

  // Merge wake waiting for the port broadcast
  typedef struct packed {
    trk_idx_t            trk;
    logic [MaxPorts-1:0] ports;
    logic                retry;
    logic                primary;
  } merge_wake_entry_t;

  // Tracker whose merged requests are settled, on its way to the release:
  // one per bank from T3, one from the reads sent back, one from a merge
  // wake, one from a primary wake that left two cycles ago. A settle for a
  // parked snoop ahead of the read primary's replay (reserve) leaves the
  // pending bit of the line to that read.
  localparam int unsigned NumSettle = NumBanks + 3;

  typedef struct packed {
    logic                 valid;
    trk_idx_t             trk;
    logic [BankWidth-1:0] bank;
    logic                 reserve;
  } trk_settle_t;

  // ===========================================================================
  // Request classes
  // ===========================================================================
  function automatic d2h_req_opcode_e trk_opcode(trk_kind_e kind);
    case (kind)
      TrkRdShared:    return D2hRdShared;
      TrkRdAny:       return D2hRdAny;
      TrkRdCurr:      return D2hRdCurr;
      TrkRdOwn:       return D2hRdOwn;
      TrkRdOwnNoData: return D2hRdOwnNoData;
      TrkItoMWr:      return D2hItoMWr;
      TrkWrCur:       return D2hWrCur;
      TrkWrInv:       return D2hWrInv;
      TrkClFlush:     return D2hClFlush;
      TrkCacheFlush:  return D2hCacheFlushed;
      default:        return D2hCacheFlushed;
    endcase
  endfunction

  function automatic logic trk_is_write(trk_kind_e kind);
    return kind inside {TrkItoMWr, TrkWrCur, TrkWrInv};
  endfunction

  function automatic logic trk_is_flush(trk_kind_e kind);
    return kind inside {TrkClFlush, TrkCacheFlush};
  endfunction

  // Kinds that receive H2D data
  function automatic logic trk_expects_data(trk_kind_e kind);
    return kind inside {TrkRdShared, TrkRdAny, TrkRdCurr, TrkRdOwn};
  endfunction

  // Kinds whose line is installed from the fill buffer on a cacheable GO
  function automatic logic trk_fills_ram(trk_kind_e kind);
    return kind inside {TrkRdShared, TrkRdAny, TrkRdOwn};
  endfunction

  function automatic logic go_is_cacheable(go_state_e state);
    return state inside {GoS, GoE, GoM};
  endfunction

  function automatic mesi_e go_to_mesi(go_state_e state);
    case (state)
      GoS:        return MesiS;
      GoE:        return MesiE;
      GoM:        return MesiM;
      GoI, GoErr: return MesiI;
      default:    return MesiI;
    endcase
  endfunction

  // GO states a request accepts (RdCurr takes no GO)
  function automatic logic go_allowed(trk_kind_e kind, go_state_e state);
    logic failed;
    failed = state inside {GoI, GoErr};
    case (kind)
      TrkRdShared: return failed || state == GoS;
      TrkRdAny: return failed || go_is_cacheable(state);
      TrkRdOwn, TrkRdOwnNoData: return failed || state inside {GoE, GoM};
      TrkRdCurr: return 1'b0;
      TrkItoMWr, TrkWrCur, TrkWrInv, TrkClFlush, TrkCacheFlush: return failed;
      default: return 1'b0;
    endcase
  endfunction

  // Read trackers, whose disallowed GO is delivered as GO-I. RdOwnNoData
  // takes no data and RdCurr no GO, so theirs is dropped.
  function automatic logic go_demotes(trk_kind_e kind);
    return kind inside {TrkRdShared, TrkRdAny, TrkRdOwn};
  endfunction

  // Everything the tracker waits for has arrived
  function automatic logic trk_complete(trk_kind_e kind, logic go_seen, go_state_e go_state,
                                        logic data_seen, logic pull_done);
    case (kind)
      TrkRdCurr:                                 return data_seen;
      TrkRdShared, TrkRdAny, TrkRdOwn:           return go_seen && data_seen;
      TrkItoMWr, TrkWrCur, TrkWrInv:             return go_seen && (pull_done || go_state == GoErr);
      TrkRdOwnNoData, TrkClFlush, TrkCacheFlush: return go_seen;
      default:                                   return 1'b0;
    endcase
  endfunction

  // Engine operations that took a partition credit at I
  function automatic logic op_takes_credit(op_kind_e kind);
    return kind inside {OpRead, OpWrite, OpAtomic};
  endfunction

  // Trackers that take merged requests
  function automatic logic trk_merges_reads(trk_kind_e kind);
    return kind inside {TrkRdShared, TrkRdAny, TrkRdOwn, TrkRdOwnNoData};
  endfunction

  function automatic logic trk_merges_writes(trk_kind_e kind);
    return kind inside {TrkRdOwn, TrkRdOwnNoData};
  endfunction

  // A fill for a read primary without merged requests frees its tracker at
  // F2, three cycles after the grant, so its credit goes back at the grant.
  function automatic logic fill_credit_early(op_kind_e primary_kind);
    return primary_kind == OpRead;
  endfunction

endpackage

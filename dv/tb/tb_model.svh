// -----------------------------------------------------------------------------
// tb_model.svh : transaction-level reference model and scoreboard
// -----------------------------------------------------------------------------

// =============================================================================
// Value history of one line
// =============================================================================
// Every byte keeps the values a reader may still see. A value stays legal for
// a read window [ts, te] when it was written no later than te and was not yet
// superseded at ts. A write that was open when its line was dropped on GO-Err
// names the host value it lies over if it was performed on the line fetched
// again (alt).
typedef struct packed {
  logic [7:0] val;
  longint     start;
  longint     fin;
  longint     dropped;
  int         wid;
  int         alt;
  byte        port;
  bit         performed;
} cand_t;

class line_hist;
  cand_t byte_hist[LineBytesTb][$];
endclass

class write_rec;
  int         wid;
  line_addr_t line;
  line_t      data;
  mask_t      mask;
  longint     start;
  int         port;
  bit         seen;
  bit         open_at_drop;
  bit         before_drop;
  bit         atomic;
  bit         held;
endclass

// Engine read or snoop data judged once the atomics it overlaps are known
class held_read;
  line_addr_t line;
  line_t      data;
  mask_t      mask;
  longint     ts;
  longint     te;
  string      who;
  int         port;
  int         token;
  bit         narrow;
endclass

typedef class pin_req;

// Burst of one port owed on R: a read from its AR, or an atomic that
// returns data from its AW. An atomic is formed once its AW and W are both in.
// Each beat is logged when R first shows it and when it is taken.
class r_burst;
  int     port;
  bit     is_atomic;
  bit     no_slot;
  int     beats;
  longint t_addr;
  longint t_formed;
  longint t_sent;
  longint t_left;
  longint shown_time[$];
  longint beat_time[$];
endclass

// Causes of a second read request for a read whose line was filled
typedef enum int {
  RefetchNone,
  RefetchUncached,
  RefetchSnoop,
  RefetchFlush,
  RefetchAtomic,
  RefetchHeld
} refetch_e;

localparam int RefetchCauses = 6;

// Held R of the Interface Specification, and the cycles by which the
// port's report to the tag lookup may lag the pins
localparam int RHeldCyclesTb = 1024;
localparam int RHeldSlack = 4;

// In-flight engine access to one line
class eng_access;
  int     port;
  bit     is_write;
  bit     is_atomic;
  bit     alloc;
  bit     full;
  longint t_begin;
  pin_req group;
  int     group_reqs;
  bit     has_write;
  bit     gone;
  // burst owed on R, and the beat that starts the line's share of it
  r_burst burst;
  int     r_first;
endclass

// Device view of one line at the pins
class dev_line;
  mesi_e  state;
  bit     dirty;
  bit     maybe_dirty;
  longint last_fill;
  longint given_up;
  bit     ev_live;
  mesi_e  ev_state;
  bit     ev_go;
  bit     ev_fwd;
  bit     ev_inv;
  longint ev_time;
  int     req_live;
  bit     snooped;
  mesi_e  snooped_prior;
  bit     snooped_fwd;
  bit     snooped_inv;
  mesi_e  snooped_final;
  function new();
    state     = MesiI;
    last_fill = -1000;
    given_up  = -1000;
  endfunction
endclass

// D2H request at the pins, until its responses are complete
class pin_req;
  d2h_req_t req;
  longint   time_sent;
  bit       go_seen;
  go_state_e go_state;
  bit       data_seen;
  bit       pull_seen;
  host_id_t pull_uqid;
  bit       pull_data_seen;
  bit       was_upgrade;
  bit       atomic_primary;
  longint   time_go;
  longint   time_done;
  mask_t    pull_byte_en;
  bit       pull_stale;
  bit [MaxPorts-1:0] member_ports;
  bit       served;
  longint   credit_idle;
  // bytes of the engine writes a write request may carry, when only
  // allocating ones are in flight
  bit       for_alloc;
  mask_t    write_mask[$];
  line_t    write_data[$];
  // sent for a read or an atomic that was its port's oldest line owed on R
  bit       owed_first;
endclass

// Snoop at the pins
class pin_snoop;
  h2d_req_t req;
  longint   time_sent;
  longint   ref_time;
  bit       rsp_seen;
  d2h_rsp_t rsp;
  bit       data_seen;
  bit       from_entry;
  bit       entry_live;
  bit       entry_go;
  mesi_e    entry_state;
  mesi_e    tag_state;
  bit       tag_may_m;
  bit       met_tracker;
  bit       write_pending;
endclass

class dh_ref_model;
  tb_cfg   cfg;
  longint  now;
  int      errors;
  int      checks;
  string   test_name;
  bit      trace;

  line_hist  hist[line_addr_t];
  // value of each quiet line whose history was folded away
  line_t     settled[line_addr_t];
  write_rec  writes[int];
  int        next_wid;
  longint    open_reads[int];
  int        next_read;

  eng_access inflight[line_addr_t][$];
  dev_line   dev[line_addr_t];
  pin_req    reqs[cqid_t];
  pin_req    pulls[host_id_t];
  pin_snoop  snoops[host_id_t];

  // statistics
  longint    snoop_latency[$];
  int        d2h_count[d2h_req_opcode_e];
  longint    h2d_data_lines;
  longint    req_times[$];
  longint    last_write_done[line_addr_t];
  int        rsp_count[string];
  pin_req    req_history[$];

  // set by a test while a flush holds partitions in no-allocate mode, and
  // the last cycle it was seen set
  bit        noalloc_window;
  longint    noalloc_seen;

  // data bits flipped in the stored words of lines with an uncorrectable error
  line_t     ecc_flips[line_addr_t];
  // last DirtyEvict of each line answered GO-Err: when it was sent and answered
  longint    drop_sent[line_addr_t];
  longint    drop_time[line_addr_t];
  // atomics begun before a drop: start of the one lost with the line, and of
  // the one that may be lost or performed on the line fetched again
  longint    amo_lost_from[line_addr_t];
  longint    amo_either_from[line_addr_t];
  // host value written at the last drop of each line
  int        drop_host[line_addr_t];
  // atomics whose result is not known yet, by the cycle each began
  longint    amo_open[line_addr_t][$];
  held_read  held_reads[$];
  // a test offers values the design never sent; rejections are counted only
  bit        probing;
  int        probe_rejects;
  eng_access write_access[int];
  // merge groups: accesses of other ports that meet a live tracker request
  pin_req    live_req[line_addr_t];
  int        line_reqs[line_addr_t];
  longint    line_taken[line_addr_t];
  int        merges;
  bit        strict_merge;

  // flush by address from its command to its CLFlush GO, and the cycle a
  // request sent in that window fetched the line again
  bit        flush_live;
  line_addr_t flush_line;
  longint    flush_start;
  longint    flush_refetch;

  // GO-I re-issues and snoops that met the line held or in transit
  pin_req    last_on_cqid[cqid_t];
  int        reissues;
  int        snoop_hits;
  int        tracker_snoops;

  // bursts owed on R by port, runs of held R, snoops by line and flushes
  r_burst    r_owed[MaxPorts][$];
  longint    r_held_from[MaxPorts];
  longint    r_runs_from[MaxPorts][$];
  longint    r_runs_to[MaxPorts][$];
  longint    head_shown_from[MaxPorts];
  longint    head_runs_from[MaxPorts][$];
  longint    head_runs_to[MaxPorts][$];
  pin_snoop  snoop_log[line_addr_t][$];
  int        flush_log_kind[$];
  int        flush_log_part[$];
  line_addr_t flush_log_line[$];
  longint    flush_log_from[$];
  longint    flush_log_to[$];

  function new(tb_cfg cfg);
    this.cfg     = cfg;
    next_wid      = 1;
    next_read     = 1;
    noalloc_seen  = -1;
    flush_refetch = -1;
    foreach (r_held_from[p]) r_held_from[p] = -1;
    foreach (head_shown_from[p]) head_shown_from[p] = -1;
  endfunction

  // ===========================================================================
  // Errors
  // ===========================================================================
  function void error(string msg);
    if (probing) begin
      probe_rejects++;
      return;
    end
    errors++;
    $display("[%0d] ERROR %s", now, msg);
    if (errors >= int'(cfg.max_errors))
      $fatal(1, "[%0d] %s: stopped after %0d errors", now, test_name, errors);
  endfunction

  function void tb_error(string msg);
    error({"testbench: ", msg});
  endfunction

  // ===========================================================================
  // Value model
  // ===========================================================================
  function line_hist get_hist(line_addr_t line);
    line_hist h;
    line_t    init;
    if (hist.exists(line)) return hist[line];
    h = new();
    if (settled.exists(line)) begin
      init = settled[line];
      settled.delete(line);
    end else begin
      init = initial_line(line);
    end
    for (int b = 0; b < LineBytesTb; b++) begin
      cand_t c;
      c.val     = init[b*8+:8];
      c.start   = 0;
      c.fin     = 0;
      c.dropped   = Never;
      c.wid       = 0;
      c.alt       = 0;
      c.port      = -1;
      c.performed = 1;
      h.byte_hist[b].push_back(c);
    end
    hist[line] = h;
    return h;
  endfunction

  // Earliest start of a window still to be judged. Snoop data, pull data and
  // atomics are judged from their own send or issue time, so they count as
  // reads here alongside the engine reads.
  function longint oldest_window();
    longint oldest = now;
    foreach (open_reads[k]) if (open_reads[k] < oldest) oldest = open_reads[k];
    foreach (snoops[u]) if (snoops[u].time_sent < oldest) oldest = snoops[u].time_sent;
    foreach (reqs[c]) if (reqs[c].time_sent < oldest) oldest = reqs[c].time_sent;
    foreach (inflight[line])
    foreach (inflight[line][i])
    if (inflight[line][i].t_begin >= 0 && inflight[line][i].t_begin < oldest)
      oldest = inflight[line][i].t_begin;
    return oldest;
  endfunction

  // Values superseded before every open window can no longer be seen
  function void collect(line_hist h, int b, longint oldest);
    for (int i = h.byte_hist[b].size() - 1; i >= 0; i--)
    if (h.byte_hist[b][i].dropped < oldest) h.byte_hist[b].delete(i);
  endfunction

  // ===========================================================================
  // History pruning
  // ===========================================================================
  // A line with no engine access, request or snoop in flight can only be
  // judged by windows that open from now on. When every byte then has one
  // value left, ended no later than now, and the others were superseded by
  // now, that value is all such a window may see, so the line is kept as one
  // settled value and its history is rebuilt from it when touched again.
  function bit settles(line_hist h, output line_t value);
    value = '0;
    for (int b = 0; b < LineBytesTb; b++) begin
      int live = 0;
      foreach (h.byte_hist[b][i]) begin
        cand_t c = h.byte_hist[b][i];
        if (c.dropped == Never) begin
          if (c.fin == Never || c.fin > now || c.start > now) return 0;
          live++;
          value[b*8+:8] = c.val;
        end else if (c.dropped > now) begin
          return 0;
        end
      end
      if (live != 1) return 0;
    end
    return 1;
  endfunction

  function void prune();
    bit         busy[line_addr_t];
    line_addr_t quiet[$];
    line_t      values[$];
    foreach (inflight[line]) busy[line] = 1;
    foreach (reqs[c]) busy[reqs[c].req.addr] = 1;
    foreach (snoops[u]) busy[snoops[u].req.addr] = 1;
    foreach (hist[line]) begin
      line_t value;
      if (busy.exists(line)) continue;
      if (!settles(hist[line], value)) continue;
      quiet.push_back(line);
      values.push_back(value);
    end
    foreach (quiet[i]) begin
      hist.delete(quiet[i]);
      settled[quiet[i]] = values[i];
    end
  endfunction

  // Every line the model holds a value for
  function void known_lines(output line_addr_t lines[$]);
    lines.delete();
    foreach (hist[line]) lines.push_back(line);
    foreach (settled[line]) lines.push_back(line);
  endfunction

  // A port's writes carry the port, so its later writes to the line supersede
  // its earlier ones in the order the port formed them
  function int write_begin(line_addr_t line, line_t data, mask_t mask, longint start, int port = -1,
                           eng_access access = null);
    line_hist h = get_hist(line);
    write_rec w = new();
    w.wid = next_wid;
    next_wid++;
    w.line   = line;
    w.data   = data;
    w.mask   = mask;
    w.start  = start;
    w.port   = port;
    writes[w.wid] = w;
    if (access != null) access.has_write = 1;
    for (int b = 0; b < LineBytesTb; b++) begin
      if (mask[b]) begin
        cand_t c;
        c.val       = data[b*8+:8];
        c.start     = start;
        c.fin       = Never;
        c.dropped   = Never;
        c.wid       = w.wid;
        c.alt       = 0;
        c.port      = byte'(port);
        c.performed = 0;
        h.byte_hist[b].push_back(c);
      end
    end
    if (access != null) write_access[w.wid] = access;
    return w.wid;
  endfunction

  // outcome: 0 performed, 1 not performed, 2 unknown (part of a failed burst)
  function void write_end(int wid, int outcome, longint fin);
    write_rec w;
    line_hist h;
    longint   after;
    longint   lost_at;
    longint   oldest;
    bit       either;
    if (!writes.exists(wid)) begin
      tb_error($sformatf("write %0d ended twice", wid));
      return;
    end
    w = writes[wid];
    h = get_hist(w.line);
    after   = w.start;
    lost_at = Never;
    oldest  = -1;
    either  = 0;

    // A write that began before its line was dropped on GO-Err either left
    // with the dropped data or was performed on the line fetched again. One
    // whose data was complete before the DirtyEvict may have been performed
    // before it, with its B held behind older writes of its ID, or may have
    // waited in its port, so a later fetch alone does not decide. It is lost
    // when it was seen before the drop, or when nothing fetched the line again,
    // and otherwise both outcomes stay legal until a read picks one.
    if (outcome == 0 && drop_time.exists(w.line) && drop_time[w.line] > w.start) begin
      if (w.before_drop || take_atomic_fate(amo_lost_from, w)) begin
        lost_at = drop_time[w.line];
      end else if (w.open_at_drop || take_atomic_fate(amo_either_from, w)) begin
        if (!requested_since(w.line, drop_sent[w.line])) lost_at = drop_time[w.line];
        else either = 1;
      end else begin
        longint refetch = refetched_at(w.line);
        if (refetch >= 0) after = refetch;
        else if (!requested_since(w.line, drop_sent[w.line])) lost_at = drop_time[w.line];
      end
    end

    for (int b = 0; b < LineBytesTb; b++) begin
      if (!w.mask[b]) continue;
      for (int i = 0; i < h.byte_hist[b].size(); i++) begin
        if (h.byte_hist[b][i].wid != wid) continue;
        if (outcome == 1) begin
          h.byte_hist[b].delete(i);
          break;
        end
        h.byte_hist[b][i].fin = fin;
        if (outcome == 0) h.byte_hist[b][i].performed = 1;
        if (lost_at != Never) begin
          h.byte_hist[b][i].dropped = lost_at;
        end else if (outcome == 0 && !either) begin
          for (int j = 0; j < h.byte_hist[b].size(); j++) begin
            if (j == i) continue;
            if (h.byte_hist[b][j].dropped != Never) continue;
            if (h.byte_hist[b][j].fin == Never) continue;
            if (h.byte_hist[b][j].fin <= after) h.byte_hist[b][j].dropped = fin;
          end
        end
        if (outcome == 0 && w.port >= 0) port_order(h, b, i, fin);
        break;
      end
      if (h.byte_hist[b].size() >= 24) begin
        if (oldest < 0) oldest = oldest_window();
        collect(h, b, oldest);
      end
    end
    writes.delete(wid);
    if (write_access.exists(wid)) write_access.delete(wid);
    if (w.held) amo_release(w.line, w.start);
  endfunction

  // Two writes of one port to one line are performed in the order the port
  // formed them, so a performed write ends the older values of its port at
  // its B, whichever B comes first, and is itself ended by a younger write of
  // the port that is already performed
  function void port_order(line_hist h, int b, int i, longint fin);
    cand_t c = h.byte_hist[b][i];
    for (int j = 0; j < h.byte_hist[b].size(); j++) begin
      cand_t o = h.byte_hist[b][j];
      if (j == i || o.port != c.port) continue;
      if (o.start < c.start && o.dropped > fin) h.byte_hist[b][j].dropped = fin;
      if (o.start > c.start && o.performed && o.fin < h.byte_hist[b][i].dropped)
        h.byte_hist[b][i].dropped = o.fin;
    end
  endfunction

  // Fate of an atomic result decided when its old value was judged
  function bit take_atomic_fate(ref longint fate[line_addr_t], input write_rec w);
    if (!fate.exists(w.line) || fate[w.line] != w.start) return 0;
    fate.delete(w.line);
    return 1;
  endfunction

  // ===========================================================================
  // Dirty lines dropped on GO-Err
  // ===========================================================================
  // The host takes memory as the line's value when it decides the GO-Err, so
  // ahead of the GO at the pins. Writes performed before the DirtyEvict that
  // ended since then went with the dropped data.
  function void dirty_dropped(line_addr_t line, longint sent);
    line_hist h = get_hist(line);
    drop_sent[line] = sent;
    drop_time[line] = now;
    foreach (writes[wid]) begin
      write_rec w = writes[wid];
      if (w.line != line || w.start >= sent) continue;
      w.open_at_drop = 1;
      w.before_drop  = w.seen || younger_done(h, w, sent);
      if (!w.before_drop) continue;
      // a write known to be in the dropped line is gone with it and joins no later fetch
      if (write_access.exists(wid)) write_access[wid].gone = 1;
      for (int b = 0; b < LineBytesTb; b++)
      foreach (h.byte_hist[b][i]) if (h.byte_hist[b][i].wid == wid) h.byte_hist[b][i].dropped = now;
    end
    for (int b = 0; b < LineBytesTb; b++) begin
      bit host_value = 0;
      foreach (h.byte_hist[b][i])
      if (h.byte_hist[b][i].dropped == Never && h.byte_hist[b][i].fin != Never &&
            h.byte_hist[b][i].start >= sent)
        host_value = 1;
      if (!host_value) continue;
      foreach (h.byte_hist[b][i])
      if (h.byte_hist[b][i].dropped == Never && h.byte_hist[b][i].fin != Never &&
            h.byte_hist[b][i].start < sent)
        h.byte_hist[b][i].dropped = now;
    end

    // An open write lies over the host value if it is performed on the line
    // fetched again. An open atomic may have been performed on either line,
    // so its result is known again only at its B and reads of the line wait.
    drop_host[line] = host_wid(h, sent);
    foreach (writes[wid]) begin
      write_rec w = writes[wid];
      if (w.line != line) continue;
      for (int b = 0; b < LineBytesTb; b++)
      foreach (h.byte_hist[b][i]) begin
        if (h.byte_hist[b][i].wid != wid) continue;
        if (!w.before_drop) h.byte_hist[b][i].alt = drop_host[line];
        if (w.atomic && h.byte_hist[b][i].dropped > now) h.byte_hist[b][i].dropped = now;
      end
      if (w.atomic && !w.held) begin
        w.held = 1;
        amo_hold(line, w.start);
      end
    end
  endfunction

  // The full-line value the host wrote when it decided the GO-Err
  function int host_wid(line_hist h, longint sent);
    int     wid = 0;
    longint latest = -1;
    foreach (h.byte_hist[0][i]) begin
      cand_t c = h.byte_hist[0][i];
      if (c.port != -1 || c.wid == 0 || c.start < sent || c.start != c.fin) continue;
      if (c.dropped != Never || c.start <= latest) continue;
      wid    = c.wid;
      latest = c.start;
    end
    return wid;
  endfunction

  // A younger write of the same port that was seen or had its B before the
  // drop shows that an older one was performed before the DirtyEvict too
  function bit younger_done(line_hist h, write_rec w, longint sent);
    foreach (writes[wid])
    if (writes[wid].line == w.line && writes[wid].port == w.port && writes[wid].start > w.start &&
          writes[wid].start < sent && writes[wid].seen)
      return 1;
    if (w.port < 0) return 0;
    for (int b = 0; b < LineBytesTb; b++) begin
      foreach (h.byte_hist[b][i]) begin
        cand_t c = h.byte_hist[b][i];
        if (c.port == byte'(w.port) && c.performed && c.start > w.start && c.start < sent) return 1;
      end
    end
    return 0;
  endfunction

  // Cycle of the request that fetched a dropped line again for the writes in
  // flight, or -1. A write or atomic is known to follow the drop only when
  // every one in flight on the line joined a request sent after the DirtyEvict.
  function longint refetched_at(line_addr_t line);
    longint first = Never;
    if (!drop_sent.exists(line) || !inflight.exists(line)) return -1;
    foreach (inflight[line][i]) begin
      eng_access a = inflight[line][i];
      if (!a.is_write && !a.is_atomic || a.gone) continue;
      if (a.group == null || a.group.time_sent <= drop_sent[line]) return -1;
      if (a.group.time_sent < first) first = a.group.time_sent;
    end
    return first == Never ? -1 : first;
  endfunction

  function bit requested_since(line_addr_t line, longint from);
    for (int i = req_history.size() - 1; i >= 0 && req_history[i].time_sent > from; i--)
    if (req_history[i].req.addr == line &&
          req_history[i].req.opcode inside {D2hRdShared, D2hRdAny, D2hRdOwn, D2hRdOwnNoData, D2hItoMWr, D2hWrCur,
                                            D2hWrInv})
      return 1;
    return 0;
  endfunction

  // Old value of an atomic whose line was dropped after it began. One whose
  // data came after the DirtyEvict was performed on the line fetched again
  // and read the host's value. One begun before it was performed either
  // before the eviction, returning the value it was issued against and losing
  // its result with the line, or after the fetch, returning the host's value.
  // An R before the drop, or an R that only the issued value explains,
  // decides for the first; without R both stay legal.
  function line_t atomic_base(line_addr_t line, longint start, line_t issued, bit has_r = 0,
                              longint r_time = 0, line_t returned = '0, mask_t returned_mask = '0,
                              mask_t bytes = '1);
    line_t host;
    bit    host_known;
    bit    as_issued;
    bit    as_host;
    if (!drop_time.exists(line) || drop_time[line] <= start) return issued;
    host_known = current(line, host, bytes);
    if (start >= drop_sent[line]) begin
      if (refetched_at(line) < 0 || !host_known) return issued;
      return host;
    end
    as_issued = has_r && bytes_equal(returned, issued, returned_mask);
    as_host   = has_r && host_known && bytes_equal(returned, host, returned_mask);
    if (has_r && (r_time <= drop_time[line] || !as_host)) begin
      amo_lost_from[line] = start;
      return issued;
    end
    if (has_r && !as_issued) return host;
    amo_either_from[line] = start;
    return host_known ? host : issued;
  endfunction

  // ===========================================================================
  // Atomic results
  // ===========================================================================
  // An atomic may be performed once its data is complete, so its result is
  // legal from then on. A result entered after the line was dropped keeps
  // both fates open.
  function int amo_begin(line_addr_t line, line_t data, mask_t mask, longint start, int port,
                         eng_access access = null);
    int       wid = write_begin(line, data, mask, start, port, access);
    write_rec w = writes[wid];
    w.atomic = 1;
    if (drop_time.exists(line) && drop_time[line] > start) begin
      line_hist h = get_hist(line);
      w.open_at_drop = 1;
      for (int b = 0; b < LineBytesTb; b++)
      foreach (h.byte_hist[b][i])
      if (h.byte_hist[b][i].wid == wid) h.byte_hist[b][i].alt = drop_host[line];
    end
    return wid;
  endfunction

  // An atomic held over a drop was lost with the line or performed on the
  // line fetched again with the result given, legal from the drop on
  function void amo_end(int wid, line_t data, bit performed, bit lost);
    write_rec w;
    line_hist h;
    if (!writes.exists(wid)) begin
      tb_error($sformatf("atomic write %0d ended twice", wid));
      return;
    end
    w = writes[wid];
    h = get_hist(w.line);
    if (amo_lost_from.exists(w.line) && amo_lost_from[w.line] == w.start) lost = 1;
    if (performed && w.held && lost) amo_lost_from[w.line] = w.start;
    if (performed && w.held && !lost) begin
      w.data = data;
      for (int b = 0; b < LineBytesTb; b++) begin
        if (!w.mask[b]) continue;
        foreach (h.byte_hist[b][i]) begin
          if (h.byte_hist[b][i].wid != wid) continue;
          h.byte_hist[b][i].val     = data[b*8+:8];
          h.byte_hist[b][i].start   = drop_time[w.line];
          h.byte_hist[b][i].dropped = Never;
        end
      end
    end
    write_end(wid, performed ? 0 : 1, now);
  endfunction

  // Reads of a line wait while an atomic begun no later than their end has
  // no known result
  function void amo_hold(line_addr_t line, longint start);
    amo_open[line].push_back(start);
  endfunction

  function void amo_release(line_addr_t line, longint start);
    if (!amo_open.exists(line)) return;
    foreach (amo_open[line][i]) begin
      if (amo_open[line][i] != start) continue;
      amo_open[line].delete(i);
      break;
    end
    if (amo_open[line].size() == 0) amo_open.delete(line);
    judge_held();
  endfunction

  function bit amo_pending(line_addr_t line, longint te);
    if (!amo_open.exists(line)) return 0;
    foreach (amo_open[line][i]) if (amo_open[line][i] <= te) return 1;
    return 0;
  endfunction

  function void judge_read(line_addr_t line, line_t data, mask_t mask, longint ts, longint te,
                           string who, int port = -1, bit narrow = 1);
    held_read r;
    if (!amo_pending(line, te)) begin
      void'(check_bytes(line, data, mask, ts, te, narrow, who, port));
      return;
    end
    r        = new();
    r.line   = line;
    r.data   = data;
    r.mask   = mask;
    r.ts     = ts;
    r.te     = te;
    r.who    = who;
    r.port   = port;
    r.token  = read_open(ts);
    r.narrow = narrow;
    held_reads.push_back(r);
  endfunction

  function void judge_held();
    int i = 0;
    while (i < held_reads.size()) begin
      held_read r = held_reads[i];
      if (amo_pending(r.line, r.te)) begin
        i++;
        continue;
      end
      held_reads.delete(i);
      void'(check_bytes(r.line, r.data, r.mask, r.ts, r.te, r.narrow, r.who, r.port));
      read_close(r.token);
    end
  endfunction

  function bit bytes_equal(line_t a, line_t b, mask_t mask);
    for (int k = 0; k < LineBytesTb; k++) if (mask[k] && a[k*8+:8] !== b[k*8+:8]) return 0;
    return 1;
  endfunction

  // Instant write by the host CPU or a line reverting to memory
  function void write_now(line_addr_t line, line_t data, mask_t mask);
    int wid = write_begin(line, data, mask, now);
    write_end(wid, 0, now);
  endfunction

  function int read_open(longint ts);
    int token = next_read;
    next_read++;
    open_reads[token] = ts;
    return token;
  endfunction

  function void read_close(int token);
    if (open_reads.exists(token)) open_reads.delete(token);
  endfunction

  // A value is visible in the window [ts, te] of a read. The first line of
  // an engine read (port 0 or above) is formed at its AR in ts, so a write
  // line that its own port forms after ts is performed after the read.
  function bit visible(cand_t c, longint ts, longint te, int port);
    if (c.start > te || c.dropped <= ts) return 0;
    return port < 0 || int'(c.port) != port || c.start <= ts;
  endfunction

  // Check bytes seen in the window [ts, te]; narrow keeps later reads to the
  // order this read chose
  function bit check_bytes(line_addr_t line, line_t data, mask_t mask, longint ts, longint te,
                           bit narrow, string who, int port = -1);
    line_hist h = get_hist(line);
    bit       ok = 1;
    int       only[LineBytesTb];
    checks++;
    for (int b = 0; b < LineBytesTb; b++) begin
      bit   legal;
      int   match;
      int   wid;
      logic [7:0] v;
      only[b] = -1;
      if (!mask[b]) continue;
      v     = data[b*8+:8];
      legal = 0;
      match = 0;
      wid   = 0;
      foreach (h.byte_hist[b][i])
      if (h.byte_hist[b][i].val === v && visible(h.byte_hist[b][i], ts, te, port)) begin
        legal = 1;
        match++;
        wid = h.byte_hist[b][i].wid;
        only[b] = i;
      end
      if (match != 1) only[b] = -1;
      // a value only an open write explains shows that write performed
      if (match == 1 && writes.exists(wid) && !probing) writes[wid].seen = 1;
      if (!legal) begin
        string allowed = "";
        foreach (h.byte_hist[b][i])
        if (visible(h.byte_hist[b][i], ts, te, port))
          allowed = {allowed, $sformatf(" %02h", h.byte_hist[b][i].val)};
        if (trace)
          foreach (h.byte_hist[b][i])
          $display(
              "  candidate %02h write %0d start %0d end %0d superseded %0d",
              h.byte_hist[b][i].val,
              h.byte_hist[b][i].wid,
              h.byte_hist[b][i].start,
              h.byte_hist[b][i].fin,
              h.byte_hist[b][i].dropped
          );
        error($sformatf(
              "%s line 0x%0h byte %0d: seen %02h, expected one of {%s } (window %0d..%0d)",
              who,
              line,
              b,
              v,
              allowed,
              ts,
              te
              ));
        ok = 0;
        break;
      end
    end
    if (ok) ok = whole_writes(h, line, data, mask, ts, te, only, who, port);
    if (!ok || !narrow || probing) return ok;
    narrow_writes(h, data, mask, ts, te, only, port);
    for (int b = 0; b < LineBytesTb; b++) begin
      if (!mask[b]) continue;
      foreach (h.byte_hist[b][i])
      if (h.byte_hist[b][i].dropped == Never && h.byte_hist[b][i].fin != Never &&
            h.byte_hist[b][i].fin <= ts && h.byte_hist[b][i].val !== data[b*8+:8])
        h.byte_hist[b][i].dropped = te;
    end
    return ok;
  endfunction

  // ===========================================================================
  // Whole writes
  // ===========================================================================
  // A line is written and read whole, so a read sees all bytes of one write
  // to the line or none of them. A byte the write did not win since may show
  // a later value.

  // Value c is superseded wherever write w is in place: c ended before w
  // began, c is an older write of w's port, or c is the host value that w
  // lies over after a drop
  function bit before_write(cand_t c, cand_t w);
    if (c.wid == w.wid) return 0;
    if (w.alt != 0 && c.wid == w.alt) return 1;
    // host writes of one cycle follow each other in the order they were made
    if (c.fin != Never && (c.fin < w.start || c.fin == w.start && c.wid < w.wid)) return 1;
    return c.port >= 0 && c.port == w.port && c.start < w.start;
  endfunction

  function void show_candidates(line_hist h, int b);
    foreach (h.byte_hist[b][i])
    $display(
        "  byte %0d candidate %02h write %0d port %0d start %0d end %0d superseded %0d over %0d",
        b,
        h.byte_hist[b][i].val,
        h.byte_hist[b][i].wid,
        h.byte_hist[b][i].port,
        h.byte_hist[b][i].start,
        h.byte_hist[b][i].fin,
        h.byte_hist[b][i].dropped,
        h.byte_hist[b][i].alt
    );
  endfunction

  function bit wrote(line_hist h, int b, int wid);
    foreach (h.byte_hist[b][i]) if (h.byte_hist[b][i].wid == wid) return 1;
    return 0;
  endfunction

  // Byte b shows v in the window, and only values from before write w explain it
  function bit shows_before(line_hist h, int b, logic [7:0] v, longint ts, longint te, cand_t w,
                            int port);
    bit any = 0;
    foreach (h.byte_hist[b][i]) begin
      cand_t c = h.byte_hist[b][i];
      if (c.val !== v || !visible(c, ts, te, port)) continue;
      if (!before_write(c, w)) return 0;
      any = 1;
    end
    return any;
  endfunction

  function bit whole_writes(line_hist h, line_addr_t line, line_t data, mask_t mask, longint ts,
                            longint te, int only[LineBytesTb], string who, int port);
    bit done[int];
    for (int b = 0; b < LineBytesTb; b++) begin
      cand_t w;
      if (only[b] < 0) continue;
      w = h.byte_hist[b][only[b]];
      if (w.wid == 0 || done.exists(w.wid)) continue;
      done[w.wid] = 1;
      for (int k = 0; k < LineBytesTb; k++) begin
        if (!mask[k] || k == b || !wrote(h, k, w.wid)) continue;
        if (!shows_before(h, k, data[k*8+:8], ts, te, w, port)) continue;
        show_candidates(h, b);
        show_candidates(h, k);
        error($sformatf(
              "%s line 0x%0h: byte %0d shows write %0d and byte %0d the %02h it replaced (window %0d..%0d)",
              who,
              line,
              b,
              w.wid,
              k,
              data[k*8+:8],
              ts,
              te
              ));
        return 0;
      end
    end
    return 1;
  endfunction

  // A write the read shows is in place at all its bytes from te on. A write
  // that had ended before the window and whose older value the read shows
  // was lost with a dropped line, at all its bytes.
  function void narrow_writes(line_hist h, line_t data, mask_t mask, longint ts, longint te,
                              int only[LineBytesTb], int port);
    cand_t shown[int];
    bit    lost[int];
    mask_t written[int];
    for (int b = 0; b < LineBytesTb; b++) begin
      if (only[b] >= 0 && h.byte_hist[b][only[b]].wid != 0)
        shown[h.byte_hist[b][only[b]].wid] = h.byte_hist[b][only[b]];
      if (!mask[b]) continue;
      foreach (h.byte_hist[b][i]) begin
        cand_t x = h.byte_hist[b][i];
        if (x.wid == 0 || x.val === data[b*8+:8] || x.fin == Never || x.fin > ts) continue;
        if (x.start > te || x.dropped <= ts) continue;
        if (shows_before(h, b, data[b*8+:8], ts, te, x, port)) lost[x.wid] = 1;
      end
    end
    if (shown.size() == 0 && lost.size() == 0) return;
    foreach (shown[wid]) begin
      written[wid] = '0;
      for (int b = 0; b < LineBytesTb; b++) written[wid][b] = wrote(h, b, wid);
    end
    for (int b = 0; b < LineBytesTb; b++) begin
      foreach (h.byte_hist[b][i]) begin
        cand_t c = h.byte_hist[b][i];
        if (c.dropped <= te) continue;
        if (lost.exists(c.wid)) h.byte_hist[b][i].dropped = te;
        foreach (shown[wid]) begin
          if (!written[wid][b] || !before_write(c, shown[wid])) continue;
          // the host value is known to lie under the write only once it was written
          if (c.wid == shown[wid].alt && c.start > ts) continue;
          h.byte_hist[b][i].dropped = te;
        end
      end
    end
  endfunction

  // The single value of the bytes in mask of a quiet line, for atomics. A
  // write or atomic whose line was dropped on GO-Err can leave two values
  // until a read picks one, and only the bytes an atomic uses need deciding.
  function bit current(line_addr_t line, output line_t value, input mask_t mask = '1);
    line_hist h = get_hist(line);
    value = '0;
    for (int b = 0; b < LineBytesTb; b++) begin
      int live = 0;
      if (!mask[b]) continue;
      foreach (h.byte_hist[b][i]) begin
        if (h.byte_hist[b][i].dropped == Never) begin
          live++;
          value[b*8+:8] = h.byte_hist[b][i].val;
        end
      end
      if (live != 1) return 0;
    end
    return 1;
  endfunction

  // After a reset the device holds nothing, so each line is what the host has
  function void reset_lines(line_t host_value[line_addr_t]);
    hist.delete();
    settled.delete();
    writes.delete();
    open_reads.delete();
    foreach (host_value[line]) begin
      line_hist h = get_hist(line);
      for (int b = 0; b < LineBytesTb; b++) begin
        h.byte_hist[b].delete();
        h.byte_hist[b].push_back('{val: host_value[line][b*8+:8], start: 0, fin: 0,
                                 dropped: Never, wid: 0, alt: 0, port: -1, performed: 1});
      end
    end
    inflight.delete();
    dev.delete();
    drop_sent.delete();
    drop_time.delete();
    amo_lost_from.delete();
    amo_either_from.delete();
    drop_host.delete();
    amo_open.delete();
    held_reads.delete();
    write_access.delete();
    reqs.delete();
    live_req.delete();
    line_taken.delete();
    last_on_cqid.delete();
    pulls.delete();
    snoops.delete();
    flush_live    = 0;
    flush_refetch = -1;
    foreach (r_owed[p]) r_owed[p].delete();
  endfunction

  // A line with an uncorrectable error leaves as stored, so undo its flips
  // before the data is held against the written values
  function line_t ecc_unflip(line_addr_t line, line_t data);
    return ecc_flips.exists(line) ? data ^ ecc_flips[line] : data;
  endfunction

  // ===========================================================================
  // Engine accesses in flight
  // ===========================================================================
  function eng_access eng_open(line_addr_t line, int port, bit is_write, bit is_atomic, bit alloc,
                               bit full);
    eng_access a = new();
    a.port      = port;
    a.is_write  = is_write;
    a.is_atomic = is_atomic;
    a.alloc     = alloc;
    a.full      = full;
    a.t_begin   = now;
    inflight[line].push_back(a);
    if (live_req.exists(line)) join_group(line, a);
    return a;
  endfunction

  function void eng_close(line_addr_t line, eng_access a, bit performed);
    if (!inflight.exists(line)) return;
    foreach (inflight[line][i]) begin
      if (inflight[line][i] == a) begin
        inflight[line].delete(i);
        break;
      end
    end
    if (inflight[line].size() == 0) inflight.delete(line);
    // the first access a group serves stands for its request, every later one merged
    if (performed && a.group != null && line_reqs[line] == a.group_reqs) begin
      if (a.group.served) merges++;
      else a.group.served = 1;
    end
    // A write completed on an owned line makes it dirty. B can follow the
    // line write by far, so a write begun before the owned copy was last
    // given up may have left with that copy and leaves the line only possibly dirty.
    if (performed && (a.is_write || a.is_atomic)) begin
      dev_line d = get_dev(line);
      last_write_done[line] = now;
      if (d.state == MesiE || d.state == MesiM) begin
        if (a.is_atomic || written_through(line, a.t_begin) || d.given_up >= a.t_begin)
          d.maybe_dirty = 1;
        else d.dirty = 1;
      end
    end
    // A write or atomic aborted on an uncorrectable data error still takes
    // the line from E to M, as the state is decided before the data is checked
    if (!performed && (a.is_write || a.is_atomic)) begin
      dev_line d = get_dev(line);
      if (d.state == MesiE) d.maybe_dirty = 1;
    end
  endfunction

  function void maybe_written(line_addr_t line);
    dev_line d = get_dev(line);
    if (d.state == MesiE || d.state == MesiM) d.maybe_dirty = 1;
  endfunction

  // A burst's line may have gone to the host as a write-through before a
  // later fill made the line E, so such a write leaves it only possibly dirty
  function bit written_through(line_addr_t line, longint from);
    for (int i = req_history.size() - 1; i >= 0 && req_history[i].time_sent >= from; i--)
    if (req_history[i].req.addr == line && req_history[i].req.opcode inside {D2hItoMWr, D2hWrCur, D2hWrInv})
      return 1;
    return 0;
  endfunction

  function bit has_access(line_addr_t line, int kind, bit alloc, int full);
    // kind 0 read, 1 write, 2 atomic; full -1 means either
    if (!inflight.exists(line)) return 0;
    foreach (inflight[line][i]) begin
      eng_access a = inflight[line][i];
      int k = a.is_atomic ? 2 : (a.is_write ? 1 : 0);
      if (k != kind) continue;
      if (kind != 2 && a.alloc != alloc) continue;
      if (full >= 0 && a.full != full[0]) continue;
      return 1;
    end
    return 0;
  endfunction

  // A read in flight while no-allocate mode was on may have been decided as
  // RdCurr then and still leave after the flush, behind a backed-up D2H Req queue
  function bit read_in_noalloc(line_addr_t line);
    if (!inflight.exists(line)) return 0;
    foreach (inflight[line][i])
    if (!inflight[line][i].is_write && !inflight[line][i].is_atomic &&
          (noalloc_window || inflight[line][i].t_begin <= noalloc_seen))
      return 1;
    return 0;
  endfunction

  // ===========================================================================
  // Lines owed on R
  // ===========================================================================
  // The agent enters every burst that R answers and each beat it takes. A
  // burst that needs no return slot, such as an unsupported one, never holds
  // up another.
  function r_burst r_open(int port, bit is_atomic, int beats, bit formed, bit no_slot);
    r_burst b = new();
    b.port      = port;
    b.is_atomic = is_atomic;
    b.no_slot   = no_slot;
    b.beats     = beats;
    b.t_addr    = now;
    b.t_formed  = formed ? now : Never;
    b.t_sent    = Never;
    b.t_left    = Never;
    for (int i = r_owed[port].size() - 1; i >= 0; i--)
    if (r_owed[port][i].t_left < now) r_owed[port].delete(i);
    r_owed[port].push_back(b);
    return b;
  endfunction

  function void r_formed(r_burst b);
    if (b != null && b.t_formed == Never) b.t_formed = now;
  endfunction

  function void r_beat(r_burst b);
    if (b == null) return;
    b.beat_time.push_back(now);
    if (b.beat_time.size() >= b.beats) b.t_left = now;
  endfunction

  function int beats_shown(r_burst b);
    int shown = 0;
    foreach (b.shown_time[i]) if (b.shown_time[i] < now) shown++;
    return shown;
  endfunction

  // Burst b is older than burst c for certain. Reads are ordered by AR and
  // atomics by AW. An atomic is formed with both its AW and its W in, so it
  // and a read whose AR lies between its AW and its forming may be in either
  // order, and either is accepted.
  function bit surely_older(r_burst b, r_burst c);
    if (b.is_atomic && !c.is_atomic) return b.t_formed < c.t_addr;
    return b.t_addr < c.t_addr;
  endfunction

  // An access is its port's oldest line owed on R that needs a slot while
  // every older burst of the port has shown its last beat on R, and every
  // beat of its own burst ahead of its line has been shown. A line whose last
  // beat R shows holds no slot, whether or not the engine has taken it. The
  // head moves a cycle later, so a beat first shown in this cycle still counts.
  function bit owed_first(eng_access a);
    r_burst own = a.burst;
    if (own == null || own.t_formed > now || own.t_sent < now) return 0;
    if (beats_shown(own) < a.r_first) return 0;
    foreach (r_owed[a.port][i]) begin
      r_burst b = r_owed[a.port][i];
      if (b == own || b.no_slot || b.t_sent < now || b.t_formed > now) continue;
      if (surely_older(b, own)) return 0;
    end
    return 1;
  endfunction

  // RdCurr of an allocating read is sent only for its port's oldest line
  // owed on R
  function bit curr_owed_first(line_addr_t line);
    if (!inflight.exists(line)) return 0;
    foreach (inflight[line][i]) begin
      eng_access a = inflight[line][i];
      if (a.is_write || a.is_atomic || !a.alloc) continue;
      if (owed_first(a)) return 1;
    end
    return 0;
  endfunction

  // Only an atomic that returns data and is its port's oldest line owed on
  // R may take a kept way
  function bit atomic_owed_first(line_addr_t line);
    if (!inflight.exists(line)) return 0;
    foreach (inflight[line][i]) begin
      eng_access a = inflight[line][i];
      if (a.is_atomic && owed_first(a)) return 1;
    end
    return 0;
  endfunction

  function bit same_set(line_addr_t a, line_addr_t b);
    line_addr_t span = line_addr_t'(NumBanks) * line_addr_t'(cfg.bank_sets);
    return a % span == b % span;
  endfunction

  // ===========================================================================
  // Held R
  // ===========================================================================
  // RVALID high and RREADY low, sampled once a cycle. Runs of at least
  // RHeldCyclesTb cycles are kept.
  function void r_sample(int port, bit held);
    if (held) begin
      if (r_held_from[port] < 0) r_held_from[port] = now;
      return;
    end
    if (r_held_from[port] >= 0 && now - r_held_from[port] >= longint'(RHeldCyclesTb)) begin
      r_runs_from[port].push_back(r_held_from[port]);
      r_runs_to[port].push_back(now - 1);
    end
    r_held_from[port] = -1;
  endfunction

  // The burst whose beat R shows, each cycle, and whether that beat ends
  // its line. The line is the port's oldest owed on R, and has its data, when
  // the beat does not end it and every other burst of the port that may still
  // need a slot is younger for certain.
  function void r_show(int port, r_burst shown, bit line_end);
    bit head = shown != null && !line_end;
    if (shown != null && shown.shown_time.size() == shown.beat_time.size()) begin
      shown.shown_time.push_back(now);
      if (shown.shown_time.size() >= shown.beats) shown.t_sent = now;
    end
    if (head)
      foreach (r_owed[port][i]) begin
        r_burst b = r_owed[port][i];
        if (b == shown || b.no_slot || b.t_sent < now) continue;
        if (!surely_older(shown, b)) head = 0;
      end
    if (head) begin
      if (head_shown_from[port] < 0) head_shown_from[port] = now;
      return;
    end
    if (head_shown_from[port] >= 0) begin
      head_runs_from[port].push_back(head_shown_from[port]);
      head_runs_to[port].push_back(now - 1);
    end
    head_shown_from[port] = -1;
  endfunction

  // The port's oldest line owed on R showed its data on R from before from
  // until to, so it waited for no data meanwhile
  function bit head_ready_through(int port, longint from, longint to);
    longint early = from - longint'(RHeldSlack);
    foreach (head_runs_from[port][i])
    if (head_runs_from[port][i] <= early && head_runs_to[port][i] >= to) return 1;
    return head_shown_from[port] >= 0 && head_shown_from[port] <= early;
  endfunction

  // The port's R was held, by the port's count, at some cycle after the
  // fill and before the request
  function bit r_held_between(int port, longint fill, longint request);
    longint first_held;
    foreach (r_runs_from[port][i]) begin
      first_held = r_runs_from[port][i] + longint'(RHeldCyclesTb);
      if (first_held < request && r_runs_to[port][i] >= fill - longint'(RHeldSlack)) return 1;
    end
    if (r_held_from[port] < 0) return 0;
    first_held = r_held_from[port] + longint'(RHeldCyclesTb);
    return first_held < request && now >= fill - longint'(RHeldSlack);
  endfunction

  // ===========================================================================
  // Second requests of a filled line
  // ===========================================================================
  // Flushes are logged from the command to the end the test saw, and every
  // snoop with its answer
  function void flush_begin(int kind, int part, line_addr_t line);
    flush_log_kind.push_back(kind);
    flush_log_part.push_back(part);
    flush_log_line.push_back(line);
    flush_log_from.push_back(now);
    flush_log_to.push_back(Never);
  endfunction

  function void flush_end();
    if (flush_log_to.size() > 0) flush_log_to[flush_log_to.size()-1] = now;
  endfunction

  // A snoop takes the line when it finds it valid and leaves it I. One not
  // yet answered may have taken it already.
  function bit snooped_between(line_addr_t line, longint from, longint to);
    if (!snoop_log.exists(line)) return 0;
    foreach (snoop_log[line][i]) begin
      pin_snoop t = snoop_log[line][i];
      if (t.time_sent < from || t.time_sent > to) continue;
      if (!t.rsp_seen || t.rsp.prior_state != MesiI && t.rsp.final_state == MesiI) return 1;
    end
    return 0;
  endfunction

  // A flush of the line, of the partition that owns it or of everything,
  // open at some time between from and to
  function bit flushed_between(line_addr_t line, int part, longint from, longint to);
    foreach (flush_log_kind[k]) begin
      if (flush_log_from[k] > to || flush_log_to[k] < from) continue;
      if (flush_log_kind[k] == int'(FlushAll)) return 1;
      if (flush_log_kind[k] == int'(FlushPartition) && flush_log_part[k] == part) return 1;
      if (flush_log_kind[k] == int'(FlushAddr) && flush_log_line[k] == line) return 1;
    end
    return 0;
  endfunction

  // An RdOwn of another line of the set, sent after the fill for an atomic
  // that was its port's oldest line owed on R. It takes only a line kept for
  // a port whose oldest line waits for its data, so not one of port, given
  // or -1, while that port's oldest line showed its data on R throughout.
  function bit taken_by_atomic(line_addr_t line, longint fill, longint request, int port);
    for (int i = req_history.size() - 1; i >= 0 && req_history[i].time_sent > fill; i--) begin
      pin_req r = req_history[i];
      if (r.time_sent >= request || r.req.opcode != D2hRdOwn || !r.owed_first) continue;
      if (r.req.addr == line || !same_set(r.req.addr, line)) continue;
      if (port < 0 || !head_ready_through(port, fill, r.time_sent)) return 1;
    end
    return 0;
  endfunction

  function bit uncached(pin_req r);
    if (r.req.opcode == D2hRdCurr || !r.go_seen) return 1;
    if (r.req.opcode == D2hRdShared) return r.go_state != GoS;
    return !(r.go_state inside {GoS, GoE, GoM});
  endfunction

  // A read whose line was filled for it is requested again only after a
  // non-cacheable answer, a snoop that took the line or a flush of it, an
  // atomic that took a kept way of the set, or a held R of the read's port
  // (Interface Specification, section GO outcomes). A read filled after a
  // snoop that waited for it may find its line gone, so the snoop counts from
  // the first request on.
  function refetch_e refetch_cause(pin_req earlier, pin_req later, int port, int part);
    line_addr_t line = later.req.addr;
    longint     fill = earlier.time_done >= 0 ? earlier.time_done : earlier.time_go;
    if (uncached(earlier)) return RefetchUncached;
    if (snooped_between(line, earlier.time_sent, later.time_sent)) return RefetchSnoop;
    if (flushed_between(line, part, earlier.time_sent, later.time_sent)) return RefetchFlush;
    if (taken_by_atomic(line, fill, later.time_sent, port)) return RefetchAtomic;
    if (port >= 0 && r_held_between(port, fill, later.time_sent)) return RefetchHeld;
    return RefetchNone;
  endfunction

  // A non-allocating write that hits an E line makes it M as well
  function bit writes_pending(line_addr_t line);
    return has_access(line, 1, 1, -1) || has_access(line, 1, 0, -1) || has_access(line, 2, 1, -1) ||
        has_access(line, 2, 0, -1);
  endfunction

  // ===========================================================================
  // Merge groups
  // ===========================================================================
  // Reads join any read or ownership request, writes and atomics only RdOwn
  // and RdOwnNoData. A port holds its second access to a line, so only the
  // first access of each port joins.
  function bit joins(d2h_req_opcode_e opcode, eng_access a);
    if (opcode inside {D2hRdOwn, D2hRdOwnNoData}) return 1;
    if (opcode inside {D2hRdShared, D2hRdAny}) return !a.is_write && !a.is_atomic;
    return 0;
  endfunction

  function void join_group(line_addr_t line, eng_access a);
    pin_req g = live_req[line];
    if (a.group != null || a.gone || a.port < 0 || a.port >= MaxPorts) return;
    if (!joins(g.req.opcode, a) || g.member_ports[a.port]) return;
    a.group      = g;
    a.group_reqs = line_reqs[line];
    g.member_ports[a.port] = 1'b1;
  endfunction

  // A group whose GO let it cache the line serves every member, so a new
  // request of a member's kind while it is open is a second request for the
  // group. A snoop or an eviction of the line since the GO, or a snoop still
  // unanswered, sends members back legally.
  function void check_group_served(d2h_req_t req, string what);
    bit read_kind = req.opcode inside {D2hRdShared, D2hRdAny, D2hRdCurr};
    bit write_kind = req.opcode inside {D2hRdOwn, D2hRdOwnNoData, D2hItoMWr, D2hWrCur, D2hWrInv};
    if (!strict_merge || !inflight.exists(req.addr) || snoop_pending(req.addr)) return;
    foreach (inflight[req.addr][i]) begin
      eng_access a = inflight[req.addr][i];
      pin_req    g = a.group;
      bit        cached;
      if (g == null || a.group_reqs != line_reqs[req.addr] || !g.go_seen) continue;
      if (a.is_write || a.is_atomic) cached = write_kind && g.go_state inside {GoE, GoM};
      else cached = read_kind && g.go_state inside {GoS, GoE, GoM};
      if (!cached) continue;
      if (line_taken.exists(req.addr) && line_taken[req.addr] >= g.time_go) continue;
      if (taken_by_atomic(req.addr, g.time_go, now, a.port)) continue;
      if (r_held_between(a.port, g.time_go, now)) continue;
      error($sformatf(
            "%s: second request for a merged group; port %0d joined the %s at %0d (GO-%s)",
            what,
            a.port,
            g.req.opcode.name(),
            g.time_sent,
            g.go_state.name()
            ));
      return;
    end
  endfunction

  function void open_group(pin_req r);
    line_addr_t line = r.req.addr;
    if (line_reqs.exists(line)) line_reqs[line]++;
    else line_reqs[line] = 1;
    live_req[line] = r;
    if (inflight.exists(line)) foreach (inflight[line][i]) join_group(line, inflight[line][i]);
  endfunction

  // ===========================================================================
  // Device state at the pins
  // ===========================================================================
  function dev_line get_dev(line_addr_t line);
    if (!dev.exists(line)) dev[line] = new();
    return dev[line];
  endfunction

  // ===========================================================================
  // Flush by address
  // ===========================================================================
  // The pins do not show the cycle in which the flush decides its line, so the
  // window opens at the command. An engine access already in flight then may
  // have been decided before the flush, and its request is not held to it.
  function void flush_addr_begin(line_addr_t line);
    flush_live    = 1;
    flush_line    = line;
    flush_start   = now;
    flush_refetch = -1;
  endfunction

  function bit in_flush(line_addr_t line);
    return flush_live && flush_line == line && now > flush_start;
  endfunction

  function bit access_before_flush(line_addr_t line);
    if (!inflight.exists(line)) return 0;
    foreach (inflight[line][i]) if (inflight[line][i].t_begin <= flush_start) return 1;
    return 0;
  endfunction

  // A read request for the line between the command and the CLFlush GO
  function void flush_fetch(d2h_req_t req, string what);
    if (!in_flush(req.addr) || access_before_flush(req.addr)) return;
    flush_refetch = now;
    error($sformatf(
          "%s: line fetched again during its flush by address, begun at %0d", what, flush_start));
  endfunction

  // No CLFlush while the line is valid in any state or in the eviction buffer.
  // An S copy held when the flush began is dropped by the flush without a
  // message, so S counts as held only when it was fetched during the flush.
  function void flush_held(d2h_req_t req, dev_line d, bit racing, string what);
    if (d.ev_live) error({what, ": CLFlush before the line's eviction entry was released"});
    if (racing) return;
    if (d.state inside {MesiE, MesiM})
      error($sformatf("%s: CLFlush of a line still held %s", what, mesi_name(d.state)));
    else if (d.state == MesiS && in_flush(req.addr) && flush_refetch >= 0)
      error(
          $sformatf(
          "%s: CLFlush of a line held S, fetched again at %0d during its flush", what, flush_refetch
          ));
  endfunction

  function void on_d2h_req(d2h_req_t req);
    dev_line      d = get_dev(req.addr);
    pin_req       r = new();
    cqid_fields_t id = req.cqid;
    string        what = $sformatf("D2H %s line 0x%0h cqid 0x%0h", req.opcode.name(), req.addr, req.cqid);
    bit           after_snoop;
    bit           racing;
    if (d2h_count.exists(req.opcode)) d2h_count[req.opcode]++;
    else d2h_count[req.opcode] = 1;
    if (reqs.exists(req.cqid)) error({what, ": cqid still in use by an earlier request"});
    r.req       = req;
    r.time_sent = now;
    r.time_go   = -1;
    r.time_done = -1;
    req_times.push_back(now);
    req_history.push_back(r);

    // eviction entries
    if (req.opcode inside {D2hDirtyEvict, D2hCleanEvict}) begin
      if (id.kind != CqidEvict) error({what, ": eviction without an eviction-entry cqid"});
      if (d.ev_live) error({what, ": second eviction of a line already in the eviction buffer"});
      // A snoop answered from the eviction entry may reach the pins ahead of
      // the eviction request itself; the entry then carries the snoop's marks.
      after_snoop = d.snooped && !(d.state inside {MesiE, MesiM});
      if (req.opcode == D2hDirtyEvict) begin
        if (after_snoop) begin
          if (d.snooped_prior != MesiM)
            error($sformatf(
                  "%s: DirtyEvict after a snoop found the line %s", what, mesi_name(d.snooped_prior)
                  ));
        end else if (!(d.state == MesiM || (d.state == MesiE && (d.dirty || d.maybe_dirty || writes_pending(
                req.addr
            )))))
          error($sformatf(
                "%s: DirtyEvict of a line held %s and never written", what, mesi_name(d.state)));
        d.ev_state = MesiM;
      end else begin
        if (after_snoop) begin
          if (d.snooped_prior != MesiE)
            error($sformatf(
                  "%s: CleanEvict after a snoop found the line %s", what, mesi_name(d.snooped_prior)
                  ));
        end else begin
          if (d.state != MesiE)
            error($sformatf("%s: CleanEvict of a line held %s", what, mesi_name(d.state)));
          if (d.state == MesiE && d.dirty)
            error({what, ": CleanEvict of a written line drops its dirty data"});
        end
        d.ev_state = MesiE;
      end
      d.ev_live  = 1;
      d.ev_go    = 0;
      d.given_up = now;
      line_taken[req.addr] = now;
      if (after_snoop) d.ev_state = d.snooped_final;
      d.ev_fwd   = after_snoop && d.snooped_fwd;
      d.ev_inv   = after_snoop && d.snooped_inv;
      d.snooped  = 0;
      d.ev_time  = now;
      d.state    = MesiI;
      d.dirty    = 0;
      d.maybe_dirty = 0;
      reqs[req.cqid] = r;
      return;
    end

    if (id.kind != CqidTracker) error({what, ": request without a tracker cqid"});
    if (req.opcode inside {D2hWrInv, D2hItoMWr} && last_on_cqid.exists(
            req.cqid
        ) && last_on_cqid[req.cqid].req.opcode inside {D2hRdOwn, D2hRdOwnNoData} &&
            last_on_cqid[req.cqid].req.addr == req.addr && last_on_cqid[req.cqid].go_seen &&
            last_on_cqid[req.cqid].go_state == GoI)
      reissues++;
    last_on_cqid[req.cqid] = r;
    // a snoop in flight may already have taken the line
    racing    = snoop_pending(req.addr);
    d.snooped = 0;
    if (req.opcode inside {D2hRdCurr, D2hRdShared, D2hRdAny, D2hRdOwn, D2hRdOwnNoData})
      flush_fetch(req, what);
    if (req.opcode != D2hCacheFlushed) begin
      if (d.req_live > 0) error({what, ": second tracker request for one line"});
      if (d.ev_live && req.opcode != D2hClFlush)
        error({what, ": request for a line still in the eviction buffer"});
    end
    case (req.opcode)
      D2hRdShared, D2hRdAny: begin
        if (req.opcode == D2hRdAny && !cfg.allow_rdany)
          error({what, ": RdAny while no partition selects it"});
        if (!(d.state inside {MesiI, MesiS}) && !racing)
          error($sformatf("%s: read miss on a line held %s", what, mesi_name(d.state)));
        if (!has_access(req.addr, 0, 1, -1)) error({what, ": no allocating engine read in flight"});
        d.state = MesiI;
      end
      // A port's oldest read may leave as RdCurr while every allowed way of
      // its set is pending or kept
      D2hRdCurr: begin
        bit explained = has_access(req.addr, 0, 0, -1) || read_in_noalloc(req.addr);
        if (!(d.state inside {MesiI, MesiS}) && !racing)
          error($sformatf("%s: RdCurr on a line held %s", what, mesi_name(d.state)));
        r.owed_first = curr_owed_first(req.addr);
        if (!explained && !r.owed_first) begin
          if (has_access(req.addr, 0, 1, -1))
            error(
                {what, ": RdCurr of an allocating read that an older line of its port precedes on R"
                });
          else error({what, ": no non-allocating engine read in flight"});
        end
        d.state = MesiI;
      end
      D2hRdOwn: begin
        if (!(d.state inside {MesiI, MesiS}) && !racing)
          error($sformatf("%s: RdOwn on a line held %s", what, mesi_name(d.state)));
        if (!has_access(
                req.addr, 1, 1, -1
            ) && !has_access(
                req.addr, 2, 1, -1
            ) && !has_access(
                req.addr, 2, 0, -1
            ))
          error({what, ": no allocating engine write or atomic in flight"});
        r.was_upgrade    = (d.state == MesiS);
        r.atomic_primary = has_access(req.addr, 2, 1, -1) || has_access(req.addr, 2, 0, -1);
        r.owed_first     = r.atomic_primary && atomic_owed_first(req.addr);
      end
      D2hRdOwnNoData: begin
        if (!(d.state inside {MesiI, MesiS}) && !racing)
          error($sformatf("%s: RdOwnNoData on a line held %s", what, mesi_name(d.state)));
        if (!has_access(req.addr, 1, 1, 1))
          error({what, ": no allocating full-line engine write in flight"});
        r.was_upgrade = (d.state == MesiS);
      end
      D2hItoMWr, D2hWrCur: begin
        alloc_write_bytes(r);
        if (req.opcode == D2hWrCur && !cfg.allow_wrcur)
          error({what, ": WrCur while no partition selects it"});
        if ((d.state inside {MesiE, MesiM}) && !racing)
          error($sformatf("%s: non-allocating write on a line held %s", what, mesi_name(d.state)));
        if (!has_access(req.addr, 1, 0, 1) && !has_access(req.addr, 1, 1, 1))
          error({what, ": no full-line engine write in flight"});
        d.state = MesiI;
      end
      D2hWrInv: begin
        alloc_write_bytes(r);
        if ((d.state inside {MesiE, MesiM}) && !racing)
          error($sformatf("%s: WrInv on a line held %s", what, mesi_name(d.state)));
        if (!has_access(req.addr, 1, 0, -1) && !has_access(req.addr, 1, 1, -1))
          error({what, ": no engine write in flight"});
        d.state = MesiI;
      end
      D2hClFlush: begin
        flush_held(req, d, racing, what);
        d.state = MesiI;
      end
      D2hCacheFlushed: begin
        foreach (dev[line])
        if (dev[line].ev_live)
          error($sformatf("%s: CacheFlushed while line 0x%0h is in the eviction buffer", what, line
                ));
        foreach (dev[line])
        if (dev[line].state inside {MesiE, MesiM})
          error(
              $sformatf(
              "%s: CacheFlushed while line 0x%0h is held %s", what, line, mesi_name(dev[line].state)
              ));
        foreach (dev[line]) dev[line].state = MesiI;
      end
      default: error({what, ": unknown opcode"});
    endcase
    if (req.opcode != D2hCacheFlushed) begin
      d.req_live++;
      check_group_served(req, what);
      open_group(r);
    end
    reqs[req.cqid] = r;
  endfunction

  // A write that finds every allowed way pending or kept, one of them kept,
  // is sent without allocation and carries exactly the bytes of one engine
  // write of the line
  function void alloc_write_bytes(pin_req r);
    if (has_access(r.req.addr, 1, 0, -1) || !has_access(r.req.addr, 1, 1, -1)) return;
    r.for_alloc = 1;
    foreach (writes[wid]) begin
      if (writes[wid].line != r.req.addr || writes[wid].atomic) continue;
      r.write_mask.push_back(writes[wid].mask);
      r.write_data.push_back(writes[wid].data);
    end
  endfunction

  function bit carries_write(pin_req r, line_t pulled, mask_t byte_en);
    line_t data = ecc_unflip(r.req.addr, pulled);
    // a full line leaves as ItoMWr or WrCur
    if (r.req.opcode == D2hWrInv && byte_en == '1) return 0;
    foreach (r.write_mask[i])
    if (r.write_mask[i] == byte_en && bytes_equal(data, r.write_data[i], byte_en)) return 1;
    return 0;
  endfunction

  function bit snoop_pending(line_addr_t line);
    foreach (snoops[u]) if (snoops[u].req.addr == line && !snoops[u].rsp_seen) return 1;
    return 0;
  endfunction

  function bit needs_go(pin_req r);
    return r.req.opcode != D2hRdCurr;
  endfunction

  function bit needs_data(pin_req r);
    return r.req.opcode inside {D2hRdCurr, D2hRdShared, D2hRdAny, D2hRdOwn};
  endfunction

  function void try_retire(pin_req r);
    dev_line d = get_dev(r.req.addr);
    bit      done;
    bit      is_pull_kind = r.req.opcode inside {D2hItoMWr, D2hWrCur, D2hWrInv, D2hDirtyEvict,
                                                  D2hCleanEvict};
    if (is_pull_kind) begin
      // only a CleanEvict may end at GO-I without a pull
      if (r.req.opcode == D2hCleanEvict) done = r.go_seen && (!r.pull_seen || r.pull_data_seen);
      else done = r.go_seen && r.pull_seen && r.pull_data_seen;
      if (r.go_seen && r.go_state == GoErr) done = 1;
    end else begin
      done = (!needs_go(r) || r.go_seen) && (!needs_data(r) || r.data_seen);
    end
    if (!done) return;
    r.time_done = now;
    if (r.req.opcode inside {D2hDirtyEvict, D2hCleanEvict}) d.ev_live = 0;
    else if (r.req.opcode != D2hCacheFlushed && d.req_live > 0) d.req_live--;
    if (r.pull_seen && pulls.exists(r.pull_uqid)) pulls.delete(r.pull_uqid);
    if (live_req.exists(r.req.addr) && live_req[r.req.addr] == r) live_req.delete(r.req.addr);
    reqs.delete(r.req.cqid);
  endfunction

  // H2D Rsp as sent by the host
  function void on_h2d_rsp(h2d_rsp_t rsp);
    pin_req  r;
    dev_line d;
    if (!reqs.exists(rsp.cqid)) begin
      tb_error($sformatf("H2D Rsp for idle cqid 0x%0h", rsp.cqid));
      return;
    end
    r = reqs[rsp.cqid];
    d = get_dev(r.req.addr);
    if (rsp.opcode inside {H2dWritePull, H2dGoWritePull}) begin
      r.pull_seen = 1;
      r.pull_uqid = rsp.uqid;
      pulls[rsp.uqid] = r;
    end
    if (rsp.opcode inside {H2dGo, H2dGoWritePull}) begin
      if (r.go_seen) tb_error($sformatf("second GO sent for cqid 0x%0h", rsp.cqid));
      r.go_seen  = 1;
      r.go_state = rsp.state;
      r.time_go  = now;
      if (r.req.opcode inside {D2hDirtyEvict, D2hCleanEvict}) d.ev_go = 1;
      else d.snooped = 0;
      if (r.req.opcode == D2hDirtyEvict && rsp.state == GoErr)
        dirty_dropped(r.req.addr, r.time_sent);
      if (r.req.opcode == D2hClFlush && flush_live && r.req.addr == flush_line) flush_live = 0;
      case (r.req.opcode)
        D2hRdShared, D2hRdAny: begin
          case (rsp.state)
            GoS: d.state = MesiS;
            GoE: d.state = MesiE;
            GoM: begin
              d.state = MesiM;
              d.dirty = 1;
            end
            default: d.state = MesiI;
          endcase
        end
        // The host counts an upgrade's S copy as gone at GO-I or GO-Err, so a
        // snoop sent from then on must find the line I
        D2hRdOwn, D2hRdOwnNoData: begin
          if (rsp.state inside {GoE, GoM}) begin
            if (r.atomic_primary) begin
              d.state       = rsp.state == GoM ? MesiM : MesiE;
              d.maybe_dirty = 1;
            end else begin
              d.state = MesiM;
              d.dirty = 1;
            end
          end else begin
            d.state = MesiI;
          end
        end
        default: ;
      endcase
      if (r.data_seen || !needs_data(r)) d.last_fill = now;
    end
    try_retire(r);
  endfunction

  // H2D Data as sent by the host
  function void on_h2d_data(h2d_data_t data);
    pin_req r;
    if (!reqs.exists(data.cqid)) begin
      tb_error($sformatf("H2D Data for idle cqid 0x%0h", data.cqid));
      return;
    end
    r = reqs[data.cqid];
    r.data_seen = 1;
    h2d_data_lines++;
    if (r.go_seen || r.req.opcode == D2hRdCurr) begin
      dev_line d = get_dev(r.req.addr);
      d.last_fill = now;
    end
    try_retire(r);
  endfunction

  // H2D Req as sent by the host
  function void on_h2d_req(h2d_req_t req);
    pin_snoop s = new();
    dev_line  d = get_dev(req.addr);
    if (snoops.exists(req.uqid)) tb_error($sformatf("snoop uqid 0x%0h reused", req.uqid));
    s.req       = req;
    s.time_sent = now;
    s.tag_state   = d.state;
    s.tag_may_m   = d.dirty || d.maybe_dirty || writes_pending(req.addr);
    s.entry_live  = d.ev_live;
    s.entry_go    = d.ev_go;
    s.entry_state = d.ev_state;
    s.met_tracker = d.req_live > 0;
    s.write_pending = writes_pending(req.addr);
    snoops[req.uqid] = s;
    snoop_log[req.addr].push_back(s);
  endfunction

  function void snoop_final(h2d_snp_opcode_e op, mesi_e prior, output mesi_e final_state);
    case (op)
      SnpData: final_state = (prior == MesiI) ? MesiI : MesiS;
      SnpInv:  final_state = MesiI;
      default: final_state = (prior == MesiM) ? MesiS : prior;
    endcase
  endfunction

  function void on_d2h_rsp(d2h_rsp_t rsp);
    pin_snoop s;
    dev_line  d;
    mesi_e    expect_final;
    bit       prior_ok;
    string    what;
    if (!snoops.exists(rsp.uqid)) begin
      error($sformatf("D2H Rsp for unknown snoop uqid 0x%0h", rsp.uqid));
      return;
    end
    s = snoops[rsp.uqid];
    d = get_dev(s.req.addr);
    what = $sformatf("%s line 0x%0h uqid 0x%0h answered %s->%s fwd %0b", s.req.opcode.name(),
                     s.req.addr, rsp.uqid, mesi_name(rsp.prior_state), mesi_name(rsp.final_state),
                     rsp.fwd_data);
    if (s.rsp_seen) error({what, ": second response"});
    s.rsp_seen = 1;
    s.rsp      = rsp;
    line_taken[s.req.addr] = now;
    if (rsp.prior_state inside {MesiE, MesiM} && (rsp.final_state != rsp.prior_state || rsp.fwd_data))
      d.given_up = now;
    if (rsp.prior_state != MesiI) snoop_hits++;
    if (s.met_tracker) tracker_snoops++;

    // Judge the prior state by the line as it was when the snoop was sent. It
    // may sit in the eviction buffer, or move there while the snoop is in flight.
    case (s.tag_state)
      MesiI: prior_ok = rsp.prior_state == MesiI;
      MesiS: prior_ok = rsp.prior_state inside {MesiS, MesiI};
      MesiE: prior_ok = rsp.prior_state == MesiE ||
                        (rsp.prior_state == MesiM && (s.tag_may_m || d.dirty || d.maybe_dirty ||
                                                      writes_pending(s.req.addr)));
      default: prior_ok = rsp.prior_state == MesiM;
    endcase
    if (s.entry_live && !s.entry_go) begin
      if (rsp.prior_state == s.entry_state) prior_ok = 1;
      if (s.entry_state == MesiE && rsp.prior_state == MesiS) prior_ok = 1;
    end
    if (s.entry_live && s.entry_go && rsp.prior_state == MesiI) prior_ok = 1;
    // A GO that reaches the entry after the snoop was sent does not end the
    // entry's answer, so a valid prior state still comes from the entry.
    s.from_entry = d.ev_live && (!d.ev_go || (s.entry_live && !s.entry_go &&
                                             rsp.prior_state != MesiI));
    if (!prior_ok)
      error($sformatf(
            "%s: prior state not possible, model held %s when the snoop was sent%s",
            what,
            mesi_name(
                s.tag_state
            ),
            s.entry_live ? $sformatf(
                " (eviction of %s in flight)", mesi_name(s.entry_state)
            ) : ""
            ));
    snoop_final(s.req.opcode, rsp.prior_state, expect_final);
    if (rsp.final_state != expect_final)
      error($sformatf("%s: final state should be %s", what, mesi_name(expect_final)));
    if (rsp.fwd_data != (rsp.prior_state == MesiM))
      error($sformatf("%s: forwarded-data flag should be %0b", what, rsp.prior_state == MesiM));
    if (s.data_seen && !rsp.fwd_data) error({what, ": data sent without the forwarded flag"});

    if (s.from_entry) begin
      if (rsp.fwd_data) d.ev_fwd = 1;
      if (s.req.opcode == SnpInv) d.ev_inv = 1;
      d.ev_state = (rsp.final_state == MesiI) ? MesiI : rsp.final_state;
    end else if (!(d.ev_live && d.ev_go)) begin
      // An entry may be snooped more than once before its request shows. The
      // marks restart after a snoop that left the line E (SnpCur), because an
      // engine write can make the line M before a later snoop finds its entry.
      if (!d.snooped || d.snooped_final == MesiE) begin
        d.snooped       = 1;
        d.snooped_prior = rsp.prior_state;
        d.snooped_fwd   = 0;
        d.snooped_inv   = 0;
      end
      d.snooped_fwd   = d.snooped_fwd || rsp.fwd_data;
      d.snooped_final = rsp.final_state;
      d.snooped_inv = d.snooped_inv || s.req.opcode == SnpInv;
      d.state = rsp.final_state;
      if (rsp.final_state != MesiM && rsp.fwd_data) begin
        d.dirty       = 0;
        d.maybe_dirty = 0;
      end
      if (rsp.final_state inside {MesiS, MesiI}) begin
        d.dirty       = 0;
        d.maybe_dirty = 0;
      end
    end
    begin
      string key = $sformatf(
          "%s %s->%s", s.req.opcode.name(), mesi_name(rsp.prior_state), mesi_name(rsp.final_state)
      );
      if (rsp_count.exists(key)) rsp_count[key] = rsp_count[key] + 1;
      else rsp_count[key] = 1;
    end
    s.ref_time = (d.last_fill > s.time_sent) ? d.last_fill : s.time_sent;
    // A snoop also waits for a write to its line that was pending when it
    // arrived, or that a fill it waits for serves. A fill completed in the
    // snoop's own cycle counts as well, because a GO and a snoop of one cycle
    // are ordered GO first. The pins show only the B of the write, which
    // follows the cycle the write is performed, so the last B of the line
    // bounds that cycle from above. A B that is not held behind older writes
    // of its ID leaves within a fixed delay of the write, so the bound is
    // close there, and only a held B loosens it.
    if ((d.last_fill >= s.time_sent || s.write_pending) && last_write_done.exists(
            s.req.addr
        ) && last_write_done[s.req.addr] > s.ref_time)
      s.ref_time = last_write_done[s.req.addr];
    snoop_latency.push_back(now - s.ref_time);
    if (!rsp.fwd_data || s.data_seen) snoops.delete(rsp.uqid);
  endfunction

  function void on_d2h_data(d2h_data_t data);
    if (snoops.exists(data.uqid)) begin
      pin_snoop s = snoops[data.uqid];
      string    what = $sformatf("snoop data uqid 0x%0h line 0x%0h", data.uqid, s.req.addr);
      if (s.data_seen) error({what, ": sent twice"});
      if (s.rsp_seen && !s.rsp.fwd_data)
        error({what, ": sent for a response without forwarded data"});
      if (data.byte_en != '1) error({what, ": byte enables not all set"});
      if (data.stale) error({what, ": marked stale"});
      judge_read(s.req.addr, ecc_unflip(s.req.addr, data.data), '1, s.time_sent, now, what, -1, 0);
      s.data_seen = 1;
      if (s.rsp_seen) snoops.delete(data.uqid);
      return;
    end
    if (pulls.exists(data.uqid)) begin
      pin_req  r = pulls[data.uqid];
      dev_line d = get_dev(r.req.addr);
      string   what = $sformatf("pull data for %s line 0x%0h", r.req.opcode.name(), r.req.addr);
      if (r.pull_data_seen) error({what, ": sent twice"});
      r.pull_data_seen = 1;
      r.pull_byte_en   = data.byte_en;
      r.pull_stale     = data.stale;
      if (r.req.opcode != D2hWrInv && data.byte_en != '1) begin
        error({what, ": byte enables not all set"});
      end
      // stale exactly when a snoop forwarded the entry or left it invalid
      if (r.req.opcode inside {D2hDirtyEvict, D2hCleanEvict}) begin
        bit expect_stale = d.ev_fwd || d.ev_state == MesiI;
        if (expect_stale && !data.stale)
          error({what, ": not marked stale after a snoop forwarded or invalidated the entry"});
        if (!expect_stale && data.stale)
          error({what, ": marked stale with no snoop on the entry, so its data is dropped"});
      end else if (data.stale) begin
        error({what, ": write data marked stale"});
      end else if (r.for_alloc && !carries_write(r, data.data, data.byte_en)) begin
        error($sformatf(
              "%s: bytes 0x%016h are not those of an engine write of the line", what, data.byte_en
              ));
      end
      // Pulled lines are judged like snoop data, so an atomic performed in
      // the line before it left waits for the old value its R brings.
      if (!data.stale)
        judge_read(r.req.addr, ecc_unflip(r.req.addr, data.data), data.byte_en, r.time_sent, now,
                   what, -1, 0);
      try_retire(r);
      return;
    end
    error($sformatf("D2H Data for unknown uqid 0x%0h", data.uqid));
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================
  function void final_checks();
    foreach (held_reads[i])
    tb_error($sformatf(
             "%s line 0x%0h: never judged, an atomic's result stayed unknown",
             held_reads[i].who,
             held_reads[i].line
             ));
    foreach (snoops[u]) begin
      if (!snoops[u].rsp_seen)
        error($sformatf("snoop uqid 0x%0h line 0x%0h never answered", u, snoops[u].req.addr));
      else if (snoops[u].rsp.fwd_data && !snoops[u].data_seen)
        error($sformatf("snoop uqid 0x%0h forwarded data never sent", u));
    end
    foreach (pulls[u])
    if (!pulls[u].pull_data_seen)
      error($sformatf(
            "pull uqid 0x%0h for line 0x%0h never answered with data", u, pulls[u].req.addr));
  endfunction

  function longint max_snoop_latency();
    longint worst = 0;
    foreach (snoop_latency[i]) if (snoop_latency[i] > worst) worst = snoop_latency[i];
    return worst;
  endfunction
endclass

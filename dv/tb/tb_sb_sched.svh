  // SCHEDULER CHECKS
  int unsigned gated_launches;
  int unsigned gated_free;
  bit [63:0] gated_max_error;  // 2^-32 ns, launches on a free port
  int unsigned order_swaps;
  int unsigned tod_pins;  // stamps that placed a pending time-of-day command
  longint unsigned gated_last_cycle;  // launch cycle of the last gated frame
  bit column_float[int];  // streams whose key_0 may miss the column of START by whole columns
  longint signed column_delta[int];

  // Frame of an expected descriptor: length, and stream and sequence from the signature
  function bit frame_is(tb_frame f, tb_tx_desc d);
    int pos;
    if (f.data.size() != d.len) return 0;
    if (!d.cfg.sig_en() || !model.signature_fits(d.cfg, d.len)) return 1;
    pos = model.signature_pos(d.cfg, d.len);
    return {f.data[pos+8], f.data[pos+9]} == 16'(d.stream) &&
        {f.data[pos+10], f.data[pos+11], f.data[pos+12], f.data[pos+13]} == d.seq;
  endfunction

  static function longint unsigned launch_point(tb_tx_desc d);
    return round_up8(d.key);
  endfunction

  // Two frames may leave in either order when one waits for the time of day and their launch
  // points are less than two columns apart; frames of one start time keep stream order
  static function bit order_free(tb_tx_desc a, tb_tx_desc b);
    longint unsigned distance;
    if (!a.gated && !b.gated) return 0;
    if (a.gated && b.gated && a.tod_key == b.tod_key) return 0;
    distance = (launch_point(a) > launch_point(b)) ? launch_point(a) - launch_point(b) :
        launch_point(b) - launch_point(a);
    return distance < ORDER_FREE_BYTES;
  endfunction

  // Frames of a stopped stream that were not released leave no trace, and none after them
  function void sched_drop_stopped(tb_frame f);
    while (expected.size() != 0 && expected[0].droppable && !frame_is(f, expected[0])) begin
      tb_tx_desc kept[$];
      int stream = expected[0].stream;
      foreach (expected[i])
      if (!(expected[i].droppable && expected[i].stream == stream)) kept.push_back(expected[i]);
      expected = kept;
    end
  endfunction

  function void stop_stream(int stream);
    foreach (expected[i]) if (expected[i].stream == stream) expected[i].droppable = 1;
  endfunction

  function void sched_pick(tb_frame f);
    if (expected.size() < 2 || frame_is(f, expected[0])) return;
    for (int i = 1; i < expected.size() && i < 16; i++) begin
      bit allowed = 1;
      for (int m = 0; m < i; m++) allowed &= order_free(expected[i], expected[m]);
      if (!allowed) break;
      if (frame_is(f, expected[i])) begin
        tb_tx_desc d = expected[i];
        expected.delete(i);
        expected.push_front(d);
        order_swaps++;
        return;
      end
    end
  endfunction

  // A stamp that the model gives without a pending SET or STEP moves the command's first
  // possible cycle past this frame; any other stamp must place it
  function void sched_place_tod(tb_frame f, tb_tx_desc d);
    int pos;
    bit [31:0] sec;
    bit [31:0] ns;
    bit [31:0] seen_sec;
    bit [31:0] seen_ns;
    if (!model.tod.pending || !d.cfg.sig_en() || !model.signature_fits(d.cfg, f.data.size()))
      return;
    if (!(model.tod.pending_kind inside {tb_tod_model::CMD_SET, tb_tod_model::CMD_STEP})) return;
    pos = model.signature_pos(d.cfg, f.data.size());
    seen_sec = {f.data[pos], f.data[pos+1], f.data[pos+2], f.data[pos+3]};
    seen_ns = {f.data[pos+4], f.data[pos+5], f.data[pos+6], f.data[pos+7]};
    model.tod.tx_stamp(f.cycle, f.column, sec, ns);
    if (sec == seen_sec && ns == seen_ns) begin
      if (model.tod.pending_first <= f.cycle) model.tod.pending_first = f.cycle + 1;
      return;
    end
    if (model.tod.pending_first > f.cycle) model.tod.pending_first = f.cycle;
    if (!model.tod.resolve_set(f.cycle, f.column, seen_sec, seen_ns))
      tb_report::error($sformatf(
                       "[tx] stamp %0d.%09d of stream %0d seq %0d fits no effect cycle of the pending %s",
                       seen_sec,
                       seen_ns,
                       d.stream,
                       d.seq,
                       model.tod.pending_kind.name()
                       ));
    else tod_pins++;
  endfunction

  // Beyond 100 ppm from 2.56 ns the column of START is not exact, and the later keys of the
  // stream follow the key_0 that was placed. The first of them seen on a free port gives the
  // offset in whole columns, which every later key of the stream takes too.
  function void sched_float_columns(tb_frame f, tb_tx_desc d);
    longint signed delta;
    if (!column_float.exists(d.stream) || column_delta.exists(d.stream) || d.index == 0) return;
    delta = longint'(f.start) - longint'(round_up8(d.key));
    if (delta > longint'(STIME_MASK >> 1)) delta -= longint'(STIME_MASK) + 1;
    if (delta < -longint'(STIME_MASK >> 1)) delta += longint'(STIME_MASK) + 1;
    tb_report::check(delta % COLUMN_BYTES == 0, $sformatf(
                     "[tx] stream %0d: keys after frame 0 move by %0d bytes, not whole columns",
                     d.stream, delta));
    column_delta[d.stream] = delta;
    $display("[tx] stream %0d: key_0 placed %0d bytes from the exact column of START", d.stream,
             delta);
    foreach (expected[i])
    if (expected[i].stream == d.stream && expected[i].index != 0)
      expected[i].key = (expected[i].key + delta) & STIME_MASK;
  endfunction

  // Before the placement: the order rule, a pending time-of-day command and the launch column
  // of a gated frame on the current time base. Frame 0 of a timed start keeps its key and also
  // waits for the first column at or after START.
  function void sched_before(tb_frame f);
    tb_tx_desc d;
    sched_pick(f);
    d = expected[0];
    sched_place_tod(f, d);
    sched_float_columns(f, d);
    if (d.gated) d.key = model.tod_column(d.tod_key, d.plan_cycle);
    else if (d.tod_check) begin
      longint unsigned column = model.tod_column(d.tod_key, d.plan_cycle);
      if (stime_before(d.key, column)) d.key = column;
    end
  endfunction

  // After the placement: a gated frame, and frame 0 of a timed start, starts at a column at or
  // after its time-of-day key, less than one column after it on a free port
  function void sched_after(tb_frame f, tb_tx_desc d, bit port_free);
    bit [127:0] launch;
    if (!d.gated && !d.tod_check) return;
    gated_launches++;
    gated_last_cycle = f.cycle;
    launch = model.tod.column_units(f.cycle, f.column);
    if (launch < d.tod_key) begin
      early++;
      tb_report::error($sformatf(
                       "[tx] stream %0d seq %0d starts %0d units before its time-of-day key",
                       d.stream,
                       d.seq,
                       d.tod_key - launch
                       ));
    end else if (port_free) begin
      bit [127:0] error_units = launch - d.tod_key;
      bit [127:0] previous = (f.column == 0) ? model.tod.column_units(f.cycle - 1, 3) :
          model.tod.column_units(f.cycle, f.column - 1);
      gated_free++;
      // the column before must lie before the key: below Q late, or INC - 3Q for column 0
      if (previous >= d.tod_key)
        tb_report::error($sformatf(
                         "[tx] stream %0d seq %0d starts %0d units after its key on a free port, a column late",
                         d.stream,
                         d.seq,
                         error_units
                         ));
      if (64'(error_units) > gated_max_error) gated_max_error = 64'(error_units);
    end
  endfunction

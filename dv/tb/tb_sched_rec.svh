// Transmit frames kept with their stream, sequence and stamp, for runs with the port overbooked.
class tb_sched_rec extends tb_frame_sink;
  typedef struct {
    int stream;
    bit [31:0] seq;
    longint unsigned cycle;
    int column;
    longint unsigned start;
    bit [31:0] stamp_sec;
    bit [31:0] stamp_ns;
  } sent_t;

  tb_model model;
  tb_stream_cfg sig_cfg;  // signature placement shared by every stream
  sent_t sent[$];
  int unsigned unreadable;
  int unsigned tod_pins;

  function new(tb_model model, tb_stream_cfg sig_cfg);
    this.model   = model;
    this.sig_cfg = sig_cfg;
  endfunction

  virtual function void put(tb_frame f);
    sent_t s;
    int pos;
    if (f.aborted) return;
    if (!model.signature_fits(sig_cfg, f.data.size())) begin
      unreadable++;
      return;
    end
    pos = model.signature_pos(sig_cfg, f.data.size());
    s.stamp_sec = {f.data[pos], f.data[pos+1], f.data[pos+2], f.data[pos+3]};
    s.stamp_ns = {f.data[pos+4], f.data[pos+5], f.data[pos+6], f.data[pos+7]};
    s.stream = int'({f.data[pos+8], f.data[pos+9]});
    s.seq = {f.data[pos+10], f.data[pos+11], f.data[pos+12], f.data[pos+13]};
    s.cycle = f.cycle;
    s.column = f.column;
    s.start = f.start;
    sent.push_back(s);
    place_tod(s);
  endfunction

  // A pending SET or STEP is placed by the first stamp that differs from the time without it
  function void place_tod(sent_t s);
    bit [31:0] sec;
    bit [31:0] ns;
    if (!model.tod.pending) return;
    if (!(model.tod.pending_kind inside {tb_tod_model::CMD_SET, tb_tod_model::CMD_STEP})) return;
    if (s.cycle < model.tod.pending_first) return;
    model.tod.tx_stamp(s.cycle, s.column, sec, ns);
    if (sec == s.stamp_sec && ns == s.stamp_ns) begin
      model.tod.pending_first = s.cycle + 1;
      return;
    end
    if (!model.tod.resolve_set(s.cycle, s.column, s.stamp_sec, s.stamp_ns))
      tb_report::error($sformatf(
                       "[tx] stamp %0d.%09d of stream %0d seq %0d fits no effect cycle of the pending %s",
                       s.stamp_sec,
                       s.stamp_ns,
                       s.stream,
                       s.seq,
                       model.tod.pending_kind.name()
                       ));
    else tod_pins++;
  endfunction
endclass

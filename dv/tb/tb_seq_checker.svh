// Follows streams whose configuration changes in mid-traffic: every frame must be the next
// sequence number of one stream, built from its old or its new configuration.
class tb_seq_checker extends tb_frame_sink;
  tb_model model;
  tb_stream_cfg current[int];
  tb_stream_cfg next_cfg[int];
  bit [31:0] next_seq[int];
  int unsigned next_index[int];  // frame number k since the start
  bit [31:0] mod_state[int][NUM_MODIFIERS];  // modifier states of the last frame
  bit [31:0] candidate_state[NUM_MODIFIERS];
  int frames[int];
  int switches[int];
  int unsigned unmatched;
  int unsigned csum_checked;  // transport checksums that a receiver validated
  int unsigned csum_errors;

  function new(tb_model model);
    this.model = model;
  endfunction

  function void expect_stream(int stream, bit [31:0] seq, tb_stream_cfg cfg);
    current[stream] = cfg.copy();
    if (next_cfg.exists(stream)) next_cfg.delete(stream);
    next_seq[stream] = seq;
    next_index[stream] = 0;
    if (!frames.exists(stream)) frames[stream] = 0;
    if (!switches.exists(stream)) switches[stream] = 0;
  endfunction

  function void new_config(int stream, tb_stream_cfg cfg);
    next_cfg[stream] = cfg.copy();
  endfunction

  function bit frame_matches(tb_frame f, int stream, tb_stream_cfg cfg);
    tb_tx_desc d = new();
    tb_bytes_t want;
    bit fit;
    d.stream = stream;
    d.seq = next_seq[stream];
    d.len = tb_model::clamp_len(cfg.len_a());
    d.cfg = cfg;
    d.index = next_index[stream];
    for (int m = 0; m < NUM_MODIFIERS; m++)
      candidate_state[m] = (d.index == 0) ? tb_model::mod_first(cfg, m) :
          tb_model::mod_next(cfg, m, mod_state[stream][m]);
    d.mod_state = candidate_state;
    d.mod_given = 1;
    if (f.data.size() != d.len) return 0;
    want = model.build_frame(d, f.start, fit);
    foreach (want[i]) if (want[i] != f.data[i]) return 0;
    return 1;
  endfunction

  virtual function void put(tb_frame f);
    if (f.aborted) return;
    foreach (current[stream]) begin
      if (frame_matches(f, stream, current[stream])) begin
        check_transport(f);
        mod_state[stream] = candidate_state;
        next_index[stream]++;
        next_seq[stream]++;
        frames[stream]++;
        return;
      end
      if (next_cfg.exists(stream) && frame_matches(f, stream, next_cfg[stream])) begin
        check_transport(f);
        current[stream] = next_cfg[stream];
        next_cfg.delete(stream);
        mod_state[stream] = candidate_state;
        next_index[stream]++;
        switches[stream]++;
        next_seq[stream]++;
        frames[stream]++;
        return;
      end
    end
    unmatched++;
    tb_report::error($sformatf(
                     "[tx] frame of %0d bytes at %0d is no stream's next frame (%s)",
                     f.data.size(),
                     f.start,
                     hex_bytes(
                         f.data, f.data.size() - 24, 20
                     )
                     ));
  endfunction

  // The frame just matched, as the model built it last
  function void check_transport(tb_frame f);
    if (!model.csum.receiver_valid) return;
    csum_checked++;
    if (transport_sum_of(f.data, f.data.size() - 4, model.csum.o) == 16'hFFFF) return;
    csum_errors++;
    tb_report::error(
        $sformatf(
        "[tx] frame of %0d bytes at %0d: transport checksum does not hold", f.data.size(), f.start
        ));
  endfunction

  function void report();
    foreach (frames[stream])
    $display(
        "[commit] stream %0d: %0d frames, %0d configuration switches, next sequence %0d",
        stream,
        frames[stream],
        switches[stream],
        next_seq[stream]
    );
    foreach (next_cfg[stream])
    tb_report::error($sformatf(
                     "[commit] stream %0d never switched to its committed configuration", stream));
  endfunction
endclass

// AXI4-Stream sink with random ready

class l1c_axi_sink;
  l1c_rng rng;
  int ready_percent = 50;
  bit stalled = 0;

  // Ready driven for the next edge
  bit ready;

  // Previous edge, for the hold rule
  bit last_valid;
  bit last_ready;
  bit last_tlast;
  bit [255:0] last_data;

  // Event being assembled
  bit [255:0] beats_q[$];
  bit [255:0] event_q[$];
  bit event_done;

  // Header beat of the next event, from the first edge it is on m_axis_tdata_o
  bit header_shown;
  bit header_new;

  int beats = 0;
  int protocol_errors = 0;

  function new(l1c_rng rng, int ready_percent);
    this.rng = rng;
    this.ready_percent = ready_percent;
  endfunction

  function void reset();
    beats_q.delete();
    event_done = 0;
    header_shown = 0;
    header_new = 0;
    last_valid = 0;
    last_ready = 0;
    ready = 0;
  endfunction

  // Sample edge e and draw ready for edge e + 1
  function void step(longint e, bit tvalid, bit [255:0] tdata, bit tlast);
    if (last_valid && !last_ready) begin
      if (!tvalid) begin
        protocol_errors++;
        if (protocol_errors < 10)
          $display("[axi] ERROR edge %0d: m_axis_tvalid_o dropped before ready", e);
      end else if (tdata != last_data || tlast != last_tlast) begin
        protocol_errors++;
        if (protocol_errors < 10)
          $display("[axi] ERROR edge %0d: m_axis_tdata_o changed before ready", e);
      end
    end
    event_done = 0;
    header_new = 0;
    if (tvalid && beats_q.size() == 0 && !header_shown) begin
      header_shown = 1;
      header_new   = 1;
    end
    if (tvalid && ready) begin
      beats++;
      beats_q.push_back(tdata);
      if (tlast) begin
        event_q = beats_q;
        event_done = 1;
        header_shown = 0;
        beats_q.delete();
      end
    end
    last_valid = tvalid;
    last_ready = ready;
    last_tlast = tlast;
    last_data = tdata;
    ready = !stalled && rng.percent(ready_percent);
  endfunction
endclass

// Reference model imports

// Setup
import "DPI-C" function int l1c_model_init(
  input string cfg_path,
  input string scene,
  input longint seed,
  input int eta,
  input int phi,
  input int et,
  input int quadrant,
  input int side
);
import "DPI-C" function int l1c_model_load_banked(input string cfg_path);
import "DPI-C" function void l1c_model_fill_row26(input int on);
import "DPI-C" function int l1c_model_apb_count();
import "DPI-C" function int l1c_model_apb_get(
  input  int index,
  output int addr,
  output int data
);

// Reset and APB
import "DPI-C" function void l1c_model_reset(input longint at_r0);
import "DPI-C" function int l1c_model_apb_write(
  input longint at_edge,
  input int addr,
  input int data,
  input int strb
);
import "DPI-C" function int l1c_model_apb_read(
  input longint at_edge,
  input int addr,
  output int data,
  output int pslverr
);
import "DPI-C" function void l1c_model_resync(input longint at_edge);
import "DPI-C" function int l1c_model_switch_waiting(
  output longint window_close,
  output longint last_old_beat,
  output longint first_beat
);
import "DPI-C" function void l1c_model_counter_reset(input longint at_edge);
import "DPI-C" function int l1c_model_alignment_edges(
  output longint wait_end,
  output longint first_zero,
  output longint window_open
);
import "DPI-C" function int l1c_model_cancels(output int idle);
import "DPI-C" function void l1c_model_read_beats(
  output longint last_beat,
  output longint next_beat
);
import "DPI-C" function void l1c_model_advance(input longint at_edge);

// Input lanes
import "DPI-C" function void l1c_model_make_crossing(
  input longint seq,
  input int crossing_number
);
import "DPI-C" function longint l1c_model_lane_word(
  input longint seq,
  input int lane,
  input int word
);
import "DPI-C" function void l1c_model_lane_frame(
  input longint seq,
  input int lane,
  input longint header_edge,
  input int valid_mask,
  input int header_ok,
  input int header_crossing,
  input int flipped_word,
  input int flipped_bit
);
import "DPI-C" function void l1c_model_lane_control(
  input longint at_edge,
  input int lane
);

// Output frames
import "DPI-C" function int l1c_model_next_frame(
  output longint at_edge,
  output int crossing,
  output int serial
);
import "DPI-C" function longint l1c_model_frame_word(
  input int lane,
  input int word
);
import "DPI-C" function int l1c_model_frames_due(input longint at_edge);
import "DPI-C" function int l1c_model_frame_residual(
  input  int  cls,
  input  int  index,
  output real fixed_et,
  output real double_et
);

// Readout
import "DPI-C" function int l1c_model_l1a(
  input longint at_edge,
  input int local_crossing,
  input longint orbit_count,
  input int refused,
  input int busy
);
import "DPI-C" function int l1c_model_next_event(
  input  int seen_event_number,
  output int beats,
  output int event_number
);
import "DPI-C" function longint l1c_model_event_word(
  input int beat,
  input int word
);
import "DPI-C" function int l1c_model_event_behind();
import "DPI-C" function longint l1c_model_event_latest(output int crossing);
import "DPI-C" function void l1c_model_event_header(
  input longint at_edge,
  input int event_number
);
import "DPI-C" function int l1c_model_event_forms();
import "DPI-C" function int l1c_model_event_copy_edges(
  output longint copy_start,
  output longint copy_edge,
  output longint overwritten,
  output longint header_edge
);
import "DPI-C" function int l1c_model_pending_copy(
  input int event_number,
  output longint copy_start,
  output longint copy_edge
);
import "DPI-C" function longint l1c_model_window_overwrite(input int event_number);
import "DPI-C" function int l1c_model_busy_ring(input longint at_edge);
import "DPI-C" function int l1c_model_busy_ring_younger();
import "DPI-C" function int l1c_model_busy(input longint at_edge);
import "DPI-C" function int l1c_model_pending();
import "DPI-C" function longint l1c_model_resync_end();
import "DPI-C" function int l1c_model_accepts_dropped();
import "DPI-C" function void l1c_model_apb_ending(
  input longint at_edge,
  input int addr,
  input int data,
  input int strb
);
import "DPI-C" function int l1c_model_window_open(output longint window_open);

// Rate counters
import "DPI-C" function void l1c_model_rate_write(
  input longint at_edge,
  input int addr,
  input int data,
  input int strb
);
import "DPI-C" function int l1c_model_rate_read(
  input  longint at_edge,
  input  int addr,
  output int data
);

// Counters, fast commands and their code
import "DPI-C" function int l1c_model_counter(input int addr);
import "DPI-C" function int l1c_model_fc_strobe(
  input longint at_edge,
  input int word
);
import "DPI-C" function int l1c_model_fc_orbit(input longint at_edge);
import "DPI-C" function int l1c_model_fc_state(
  output int crossing,
  output longint orbit_count
);
import "DPI-C" function int l1c_model_fc_encode(input int command);
import "DPI-C" function int l1c_model_fc_decode(
  input  int word,
  output int command
);

// Timing lanes and out-of-time rejection
import "DPI-C" function int l1c_model_oot_knobs(
  input int oot_mean,
  input int reject
);
import "DPI-C" function void l1c_model_fill_timing(input int on);
import "DPI-C" function int l1c_model_frame_timing(
  output int flagged_ecal,
  output int flagged_hcal,
  output int rejected_ecal,
  output int rejected_hcal
);
import "DPI-C" function void l1c_model_study_print();

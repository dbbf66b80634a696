/* Cassis-L1CT reference model, DPI-C interface */
#ifndef L1C_MODEL_H
#define L1C_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Conventions
 *
 * An edge is a clock edge number counted by the testbench from any origin,
 * the same origin in every call. Edges given to the model never decrease
 * from one call to the next. Every call that takes an edge e, except
 * l1c_model_lane_frame, tells the model that every input event before e
 * (lane frames, APB writes, fast commands) has been reported, and the model
 * runs its receiver and read schedule up to e - 1. Lane frames are therefore
 * reported no later than their header edge, and may be reported earlier.
 *
 * Events of one edge are reported in this order: the APB write that ends at
 * the edge (l1c_model_apb_ending), l1c_model_advance of the edge, the sink
 * handshakes (l1c_model_event_header, l1c_model_next_event), the
 * fast-command strobe (l1c_model_l1a, l1c_model_resync,
 * l1c_model_counter_reset), then the APB transfer. An APB call at edge e runs the model through e first, so a
 * write takes effect after every count of its own edge (a write in the
 * cycle of a count clears the counter), and a read sees every count up to
 * and including e. A read is reported at its setup edge, where it takes its
 * value, and a write at the edge at which pready_o is sampled.
 *
 * 64-bit words are passed as long long (SystemVerilog longint) and are bit
 * patterns. 32-bit register values are passed as int. A 256-bit readout
 * beat is four 64-bit words, word 0 in bits 63:0.
 *
 * Units: tower ET in 0.5 GeV LSB, object ET in 0.5 GeV LSB, ET argument of
 * l1c_model_init in GeV, positions in core indices (eta 0 to 27, phi 0 to
 * 17) of the chip given by quadrant and side.
 *
 * Functions that return int give 0 or a positive value on success and a
 * negative value on error, with a message on stderr.
 *
 * Edges the specification leaves open are fixed as below. Keep stimulus a
 * few edges clear of them.
 *  - The crossing record is in the ring, and is the latest record, from the
 *    edge at which word 9 of its frame is sent (output header edge + 9), as
 *    the specification gives. An accept at that edge sees it.
 * The alignment, the read beats of a realignment and of a cancelled switch,
 * the bank flip, the LANE_MASK edge and the register read edges follow the
 * specification.
 *  - A frame is read when its header was recorded (lane locked at arrival)
 *    and on time, even if the lane lost lock before the read. This matters
 *    only with LOCK_CONFIG.loss below 3.
 *  - The copy edge of each event, its form, the drops and busy from the
 *    ring lifetime follow the Copy timing and Busy and drops sections from
 *    the accept edges, the record edges and the edges at which the last
 *    beat of each event is taken (l1c_model_next_event).
 */

/* Setup */

/* Loads a configuration file and selects the scene. eta, phi and et place a
 * single object by hand when all three are at least 0, otherwise pass -1.
 * quadrant and side override REGION of the file when at least 0. After
 * this call the model is in reset and the APB list holds the writes that
 * program the file (see l1c_model_apb_get). Scenes: pileup, jet, egamma,
 * tau, plateau, saturated, links, readout, reconfig, dense, sums, ties, oot. */
int l1c_model_init(const char *cfg_path, const char *scene, long long seed,
                   int eta, int phi, int et, int quadrant, int side);

/* Fills word 9 of lanes 16 to 23 and 26, which would carry row 26, with a
 * non-zero pattern in every crossing made after this call, when on is 1. The
 * header CRC covers the pattern, and the towers and timing bits of row 26
 * still read as zero. Call it after l1c_model_init. */
void l1c_model_fill_row26(int on);

/* Set every out-of-time bit of rows 0 to 25 on the timing lanes in every crossing made
 * after this call, when on is 1. Call it after l1c_model_init. */
void l1c_model_fill_timing(int on);

/* Knobs of the oot scene (+OOT_MEAN, +REJECT): the mean of the out-of-time
 * deposits in percent of the in-time pileup (default 100), and reject 1 to
 * keep the rejection masks of the file or 0 to replace REJECT_ECAL and
 * REJECT_HCAL by zero in the APB list and the model. Call it after
 * l1c_model_init and before taking the APB list. Returns -1 for a mean
 * outside 0 to 1000 or a reject other than 0 and 1. */
int l1c_model_oot_knobs(int oot_mean, int reject);

/* Out-of-time study of the oot scene over every crossing made so far, for
 * cls 0 jets or 1 e/gamma and reject 0 (rejection off) or 1 (the rejection
 * settings of the file): in-time objects above 20 GeV, those matched by an
 * object within one tower, objects above 20 GeV that match none, and the mean
 * ET of the matched objects above their in-time ET in GeV. Returns the count
 * of crossings studied, 0 for other scenes. */
int l1c_model_study(int cls, int reject, int *truth, int *matched, int *extra,
                    double *mean_excess);

/* Prints the study table of l1c_model_study on stdout. */
void l1c_model_study_print(void);

/* Replaces the APB list with the banked writes of another file followed by
 * the BANK_SWITCH request. Use it for the second set of the reconfig
 * scene. Global registers of that file are ignored. */
int l1c_model_load_banked(const char *cfg_path);

/* APB list. Order: global registers, banked registers (shadow bank),
 * BANK_SWITCH request, and CONTROL last (readout_enable). The testbench
 * performs every write and reports it with l1c_model_apb_write. Both banks
 * reset to the same values, so the file's banked values become active at
 * the first crossing 0 read after the request. */
int l1c_model_apb_count(void);
int l1c_model_apb_get(int index, int *addr, int *data);

/* Reset and APB */

/* Reset release: edge_r0 is the first edge at which rst_ni is sampled high.
 * Clears all model state except the scene and the ring contents, and puts
 * every register at its reset value. Call it after every reset. */
void l1c_model_reset(long long edge_r0);

/* Reports an APB write at edge (the access phase edge at which pready_o is
 * sampled high), after the strobe of that edge. Returns the expected pslverr (0 or 1). An accepted write
 * updates the model registers, as the block does: shadow bank, LANE_MASK
 * (from the first read beat at edge + 3 or later), BANK_SWITCH request, CONTROL.resync,
 * CONTROL.counter_reset, counter clears. strb is the 4-bit pstrb_i. */
int l1c_model_apb_write(long long edge, int addr, int data, int strb);

/* Predicts an APB read whose setup phase is sampled at edge, after the
 * fast-command strobe and the event fetches of that edge. Returns 1 when
 * *data is predicted (configuration registers, ID, VERSION, STATUS,
 * BANK_SWITCH, the active-bank mirror, ORBIT_COUNT, EVENT_COUNT, CROSSING
 * and LANE_ALIGNED), 0 when it is not (the counters, see
 * l1c_model_counter). STATUS.busy reads as 0, because busy_o as sampled at
 * the setup edge is the testbench's to give. *pslverr is always
 * predicted. */
int l1c_model_apb_read(long long edge, int addr, int *data, int *pslverr);

/* Fast-command effects, edge of the fc_valid strobe that carried them. A
 * resync after an alignment window has closed and before the new schedule
 * reads its first crossing cancels the switch: the read timebase keeps its
 * old crossing count and slots, and reads at once if it was already idle. */
void l1c_model_resync(long long edge);
void l1c_model_counter_reset(long long edge);

/* Returns 1 while an alignment has closed its window and its schedule has
 * not yet read its first crossing, with the edge at which the window closed,
 * the read beat of the last crossing of the old schedule and the read beat
 * of the first crossing of the new one. */
int l1c_model_switch_waiting(long long *window_close, long long *last_old_beat,
                             long long *first_beat);

/* Header beats of the last crossing that the read timebase has read and of the next one it
 * will read, as of the inputs reported so far. */
void l1c_model_read_beats(long long *last_beat, long long *next_beat);

/* Count of alignment windows closed since init, with the end of the latest
 * lock wait, the first crossing-zero header of a locked unmasked lane seen
 * from then on (-1 when none yet) and the opening edge of the latest window. */
int l1c_model_alignment_edges(long long *wait_end, long long *first_zero,
                              long long *window_open);

/* Count of cancelled switches since init, and in *idle of those whose
 * realignment started while the read timebase was idle, seven or more edges
 * after the old schedule's last read beat, so that the next old crossing is
 * read three edges after the start. */
int l1c_model_cancels(int *idle);

/* Declares that every input up to and including edge has been reported. */
void l1c_model_advance(long long edge);

/* Input lanes */

/* Draws the scene towers of input crossing seq (0, 1, 2, ... in order)
 * with the given crossing number. Call it for every seq in order before
 * asking for its lane words. */
void l1c_model_make_crossing(long long seq, int crossing_number);

/* Word 0 to 9 of the healthy frame of lane 0 to 26 for crossing seq. Lanes
 * 24 to 26 carry the timing bits. The header carries the CRC of the same
 * lane's payload of crossing seq - 1, or 0 for the first crossing made. */
long long l1c_model_lane_word(long long seq, int lane, int word);

/* Reports what the PHY did to one frame of a lane. header_edge is the edge
 * at which word 0 is at the port, word k follows at header_edge + k.
 * valid_mask bit k is set when word k was sent with valid. header_ok is 1
 * when word 0 had valid, control, marker 0xBC and the lane's own id, and
 * header_crossing is the crossing number it carried. flipped_word (1 to 9)
 * and flipped_bit (0 to 63) give one inverted payload bit, or -1 for none.
 * A lane that sends nothing gets no call. Frames of one lane are reported
 * in header-edge order, at the latest at their header edge. */
void l1c_model_lane_frame(long long seq, int lane, long long header_edge,
                          int valid_mask, int header_ok, int header_crossing,
                          int flipped_word, int flipped_bit);

/* Reports a payload word that lane sent with control set, at edge, in
 * edge order and no later than edge. A locked lane counts it as a header
 * error, because it is a control word away from the expected cycle. The
 * word's data is used as sent and the frame keeps its status. */
void l1c_model_lane_control(long long edge, int lane);

/* Output frames */

/* Fetches the next expected output frame, in order: the edge of its header
 * on tx_data_o, its crossing number and serial. Returns 1 when a frame was
 * fetched and 0 when the inputs reported so far do not determine it yet.
 * A frame is ready 29 edges before its header edge, so the testbench may
 * fetch ahead after l1c_model_advance and compare the edges when the block
 * presents its header. */
int l1c_model_next_frame(long long *edge, int *crossing, int *serial);

/* Word 0 to 9 of output lane 0 to 2 of the frame just fetched. */
long long l1c_model_frame_word(int lane, int word);

/* Number of expected frames whose header edge is at or before edge and
 * that have not been fetched, for the end-of-run and watchdog checks. */
int l1c_model_frames_due(long long edge);

/* Timing counts of the frame just fetched, as record words 22 and 23 carry
 * them. Returns 0 when no frame was fetched. */
int l1c_model_frame_timing(int *flagged_ecal, int *flagged_hcal, int *rejected_ecal,
                           int *rejected_hcal);

/* ET residuals for the frame just fetched. cls 0 jets, 1 e/gamma, index 0
 * to 11 as in the frame. Returns 1 when the slot holds an object, with its
 * output ET (LSB) and the double-precision ET of the same object (LSB). */
int l1c_model_frame_residual(int cls, int index, double *fixed_et,
                             double *double_et);

/* Readout */

/* Reports an L1 accept decoded at edge, at local crossing t, with the
 * orbit counter at the accept. refused is 1 when the testbench knows the
 * block refuses it (before the first BC0, phase error, readout disabled as
 * CONTROL.readout_enable stands after edge + 1).
 * The model adds the resync, from its start edge up to the edge before its
 * end, and returns 1 when the accept is refused. busy is busy_o at the
 * accept, which the model does not need: an accept is dropped at its third
 * edge when 32 older kept events have not started their copy by the edge
 * before. When an accept and a counter reset or a resync come in one word,
 * call this function first. */
int l1c_model_l1a(long long edge, int local_crossing, long long orbit_count,
                  int refused, int busy);

/* Edge at which the latest resync ended, -2 while one is under way and -1
 * before the first. */
long long l1c_model_resync_end(void);

/* Accepts dropped since reset, each at its third edge. */
int l1c_model_accepts_dropped(void);

/* Fetches the expected event for the event number seen in the block's
 * header beat, at the edge at which its last beat is taken and after
 * l1c_model_advance of that edge, because that edge frees a derandomizer
 * slot. Returns the number of dropped accepts skipped (0 or more), -1 when
 * a kept event was skipped or the event seen was dropped (the expected
 * event is returned anyway), -2 when no event is expected. *beats counts
 * the header beat, *event_number is the expected number. */
int l1c_model_next_event(int seen_event_number, int *beats,
                         int *event_number);

/* Word 0 to 3 of beat 0 to beats - 1 of the event just fetched. */
long long l1c_model_event_word(int beat, int word);

/* Serials from the first record of the window of the event just fetched
 * back to the latest record in the ring at its accept, negative when the
 * window lies ahead, or L1C_MODEL_NO_RECORD when the ring held no record
 * then. A window 512 or more behind was overwritten before its accept, so
 * its event is sent without data whenever it is copied. */
#define L1C_MODEL_NO_RECORD (-1000000000)
int l1c_model_event_behind(void);

/* Serial of the latest record in the ring at the accept of the event just fetched, with its
 * crossing number in *crossing, or -1 for both when the ring held no record then. */
long long l1c_model_event_latest(int *crossing);

/* Reports the edge at which the header beat of event_number first appears
 * on m_axis_tdata_o, before l1c_model_next_event of that event. */
void l1c_model_event_header(long long edge, int event_number);

/* Form of the event just fetched, from its copy edge: L1C_MODEL_WITHOUT_DATA
 * when the ring held no record at its accept, a crossing of its window was
 * not written or holds another crossing, or its first crossing was
 * overwritten at or before its copy edge, L1C_MODEL_WITH_DATA otherwise. */
#define L1C_MODEL_WITH_DATA 1
#define L1C_MODEL_WITHOUT_DATA 2
int l1c_model_event_forms(void);

/* Edges of the event just fetched: the edge at which its copy started, its
 * copy edge (-1 when the model had not finished its copy at the fetch),
 * the first overwrite of its window (-1 when none) and the header edge
 * reported. Returns 1 when the window has been overwritten. */
int l1c_model_event_copy_edges(long long *copy_start, long long *copy_edge,
                               long long *overwritten, long long *header_edge);

/* Edge at which the copy of a pending kept event started and its copy edge,
 * each -1 while not reached. Returns 0, with both -1, when the event is not
 * pending or was dropped. */
int l1c_model_pending_copy(int event_number, long long *copy_start,
                           long long *copy_edge);

/* Edge at which the first crossing of the window of a pending event is
 * overwritten, or -1 while the model does not know it yet (the record 512
 * serials later is not evaluated) or the event is not pending. */
long long l1c_model_window_overwrite(int event_number);

/* Busy from the ring lifetime at edge, 1 or 0. A kept event whose accept
 * found a record sets it from the fourteenth edge after its strobe and the
 * fourth edge after the record that puts its first crossing 384 serials
 * behind, through the third edge after its copy edge. Call it on every
 * edge after the fetch and accept calls of that edge. */
int l1c_model_busy_ring(long long edge);

/* 1 when the last l1c_model_busy_ring answered 1 only because of events
 * behind an older kept event that was not yet copied. */
int l1c_model_busy_ring_younger(void);

/* busy_o expected at edge, as the bits of its causes: 1 the levels, 2 the
 * ring lifetime, 4 reset, 8 a resync, 16 readout disabled, 32 a fast-command
 * phase error, 64 no BC0 since reset or a phase relearn. Call it once on
 * every edge from R0, after every other report and read of the edge. For
 * the levels, an event is pending from the third edge after its accept up
 * to the edge before the fetch of its event, a dropped accept never, and
 * busy_o at edge shows the BUSY_LEVELS hysteresis state of edge - 2. */
#define L1C_MODEL_BUSY_LEVEL 1
#define L1C_MODEL_BUSY_RING 2
#define L1C_MODEL_BUSY_RESET 4
#define L1C_MODEL_BUSY_RESYNC 8
#define L1C_MODEL_BUSY_DISABLED 16
#define L1C_MODEL_BUSY_PHASE 32
#define L1C_MODEL_BUSY_NO_BC0 64
int l1c_model_busy(long long edge);

/* Accepted events whose last beat has not been fetched. */
int l1c_model_pending(void);

/* Reports the APB write whose pready_o is sampled at edge, before
 * l1c_model_advance of that edge, so that the alignment sees a LANE_MASK or
 * LOCK_CONFIG.timeout and the fast-command strobe a CONTROL.resync or an
 * ORBIT_LENGTH taken at that edge. The write itself is still reported by
 * l1c_model_apb_write. */
void l1c_model_apb_ending(long long edge, int addr, int data, int strb);

/* Returns 1 while an alignment window is open, with its opening edge. */
int l1c_model_window_open(long long *window_open);

/* Rate counters */

/* Reports an accepted write of RATE_INTERVAL or a rate threshold (0x0900 to 0x090C) at the edge
 * at which its pready_o is sampled, after the strobe of that edge. It applies from the interval
 * that opens after the first closing edge at or after that edge. */
void l1c_model_rate_write(long long edge, int addr, int data, int strb);

/* Predicts a read of a rate register whose setup phase is sampled at edge. Returns 1 with *data
 * for RATE_INTERVAL, the thresholds, RATE_STATUS, RATE_JET, RATE_EGAMMA, RATE_TAU, RATE_L1A and
 * RATE_EVENTS, RATE_REJECT_ECAL and RATE_REJECT_HCAL, and 0 for RATE_DROPPED and RATE_BUSY,
 * which the testbench follows. Rejected deposits count with their frame. Every decoded
 * BC0 ends an orbit, frames count at the edge at which their word 9 is sent, accepts at their
 * strobe and events at the edge at which their last beat is taken, and the results change at
 * the fourth edge after the closing edge. */
int l1c_model_rate_read(long long edge, int addr, int *data);

/* Counters and fast-command code */

/* Model value of a counter register (0x0060 to 0x0080 and the lane
 * counters of lanes 0 to 26 at 0x0100 to 0x02AC) as of the inputs reported so far, or -1
 * when the model does not predict it. Every counter is 16 bits and holds
 * at 0xFFFF. Ask for it right after l1c_model_apb_read at the setup edge
 * of the read. */
int l1c_model_counter(int addr);

/* Reports the fast-command strobe sampled at edge, before its effects
 * (l1c_model_l1a, l1c_model_counter_reset, l1c_model_resync). The model
 * decodes it as the block does: phase check and relearn (FC_CONFIG), single
 * error correction, the local crossing counter, which wraps at the orbit
 * length of the read timebase, the orbit counter and the BC0 check. It keeps
 * CNT_FC_SINGLE, CNT_FC_DOUBLE, CNT_FC_PHASE, CNT_BC0, CROSSING and
 * ORBIT_COUNT. Returns the command bits, or -1 when the strobe is ignored
 * (off phase or a double error). */
int l1c_model_fc_strobe(long long edge, int word);

/* Orbit length at which the local crossing counter of a strobe at edge
 * wraps, the one that the read timebase took at its latest alignment (the
 * reset value before the first). */
int l1c_model_fc_orbit(long long edge);

/* Local crossing counter and orbit counter after the last strobe. Returns
 * bc0_seen in bit 0 and the phase error flag in bit 1. */
int l1c_model_fc_state(int *crossing, long long *orbit_count);

/* Extended Hamming (8,4) code of the four command bits (bit 0 BC0, 1 L1
 * accept, 2 resync, 3 counter reset). Decoding returns 0 for a clean word,
 * 1 for a corrected single error and 2 for a double error (ignored). */
int l1c_model_fc_encode(int command);
int l1c_model_fc_decode(int word, int *command);

#ifdef __cplusplus
}
#endif

#endif

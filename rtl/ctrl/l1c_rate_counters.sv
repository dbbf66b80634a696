// Rate counters

module l1c_rate_counters
  import l1c_pkg::*;
  import l1c_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  local_reg_e                    select_i,
    input  logic                          write_i,
    input  logic       [ApbDataWidth-1:0] wdata_i,
    output logic       [ApbDataWidth-1:0] rdata_o,

    // Counted sources
    input logic                        bc0_i,
    input logic                        l1a_i,
    input logic                        dropped_i,
    input logic                        event_sent_i,
    input logic                        busy_i,
    input logic                        record_valid_i,
    input logic          [EtWidth-1:0] jet_et_i,
    input logic          [EtWidth-1:0] egamma_et_i,
    input logic          [EtWidth-1:0] tau_et_i,
    input timing_count_t               rejected_ecal_i,
    input timing_count_t               rejected_hcal_i
);

  // Edges from the port edge of each source to the edge at which it is sampled here. A drop is
  // the latest, because the readout reports it one edge after the accept pulse. Every source is
  // delayed to the drop, so one edge closes an interval for all of them.
  localparam int unsigned Bc0Edges = 2;
  localparam int unsigned L1aEdges = 3;
  localparam int unsigned DroppedEdges = 4;
  localparam int unsigned EventEdges = 1;
  localparam int unsigned BusyEdges = 0;
  localparam int unsigned RecordEdges = 0;
  localparam int unsigned CountEdges = DroppedEdges;
  localparam int unsigned Bc0Delay = CountEdges - Bc0Edges;
  localparam int unsigned L1aDelay = CountEdges - L1aEdges;
  localparam int unsigned EventDelay = CountEdges - EventEdges;
  localparam int unsigned BusyDelay = CountEdges - BusyEdges;
  localparam int unsigned RecordDelay = CountEdges - RecordEdges;

  // Settings are taken as they stood at the port edge of the closing BC0
  localparam int unsigned SettingsDelay = CountEdges - 1;

  typedef logic [EtWidth-1:0] et_t;
  typedef logic [RateCountWidth-1:0] count_t;
  typedef timing_count_t [1:0] rejected_t;

  typedef struct packed {
    logic [RateIntervalWidth-1:0] interval;
    et_t [RateClasses-1:0]        threshold;
  } settings_t;

  localparam settings_t SettingsReset = '{interval: RateIntervalReset, threshold: '0};

  settings_t                                          settings_q;
  settings_t [    SettingsDelay-1:0]                  settings_delay_q;
  et_t       [      RateClasses-1:0]                  threshold_q;
  logic      [         Bc0Delay-1:0]                  bc0_q;
  logic      [         L1aDelay-1:0]                  l1a_q;
  logic      [       EventDelay-1:0]                  event_q;
  logic      [        BusyDelay-1:0]                  busy_q;
  et_t       [      RecordDelay-1:0][RateClasses-1:0] et_q;
  rejected_t [      RecordDelay-1:0]                  rejected_q;
  logic      [RateIntervalWidth-1:0]                  orbits_q;
  logic      [RateIntervalWidth-1:0]                  last_orbit_q;
  logic      [  RateStatusWidth-1:0]                  intervals_q;
  count_t    [      RateResults-1:0]                  count_q;
  count_t    [      RateResults-1:0]                  result_q;

  et_t       [      RateClasses-1:0]                  et_now;
  et_t       [      RateClasses-1:0]                  et_late;
  rejected_t                                          rejected_now;
  rejected_t                                          rejected_late;
  logic                                               bc0_late;
  logic                                               close;
  logic      [           RateBusy:0]                  hit;
  count_t    [      RateResults-1:0]                  amount;
  logic      [RateIntervalWidth-1:0]                  next_last_orbit;

  // Settings use the low half of the write data only
  logic                                               unused_wdata;
  assign unused_wdata = ^wdata_i[ApbDataWidth-1:RateIntervalWidth];

  // Hold the written settings
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settings_q <= SettingsReset;
    end else if (write_i) begin
      unique case (select_i)
        LocalRateInterval: settings_q.interval <= wdata_i[RateIntervalWidth-1:0];
        LocalRateJetThr:   settings_q.threshold[RateJet] <= wdata_i[EtWidth-1:0];
        LocalRateEgThr:    settings_q.threshold[RateEgamma] <= wdata_i[EtWidth-1:0];
        LocalRateTauThr:   settings_q.threshold[RateTau] <= wdata_i[EtWidth-1:0];
        default:           ;
      endcase
    end
  end

  // Take the leading object ET of each class and the rejected counts from the record, zero
  // without a record
  always_comb begin
    et_now = '0;
    rejected_now = '0;
    if (record_valid_i) begin
      et_now[RateJet] = jet_et_i;
      et_now[RateEgamma] = egamma_et_i;
      et_now[RateTau] = tau_et_i;
      rejected_now[0] = rejected_ecal_i;
      rejected_now[1] = rejected_hcal_i;
    end
  end

  // Delay every source and the settings to the common edge
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settings_delay_q <= {SettingsDelay{SettingsReset}};
      bc0_q            <= '0;
      l1a_q            <= '0;
      event_q          <= '0;
      busy_q           <= '0;
      et_q             <= '0;
      rejected_q       <= '0;
    end else begin
      settings_delay_q[0] <= settings_q;
      for (int unsigned stage = 1; stage < SettingsDelay; stage++) begin
        settings_delay_q[stage] <= settings_delay_q[stage-1];
      end
      bc0_q[0]   <= bc0_i;
      l1a_q[0]   <= l1a_i;
      event_q[0] <= event_sent_i;
      busy_q[0]  <= busy_i;
      for (int unsigned stage = 1; stage < Bc0Delay; stage++) bc0_q[stage] <= bc0_q[stage-1];
      for (int unsigned stage = 1; stage < L1aDelay; stage++) l1a_q[stage] <= l1a_q[stage-1];
      for (int unsigned stage = 1; stage < EventDelay; stage++) event_q[stage] <= event_q[stage-1];
      for (int unsigned stage = 1; stage < BusyDelay; stage++) busy_q[stage] <= busy_q[stage-1];
      et_q[0] <= et_now;
      rejected_q[0] <= rejected_now;
      for (int unsigned stage = 1; stage < RecordDelay; stage++) begin
        et_q[stage] <= et_q[stage-1];
        rejected_q[stage] <= rejected_q[stage-1];
      end
    end
  end

  assign bc0_late = bc0_q[Bc0Delay-1];
  assign et_late = et_q[RecordDelay-1];
  assign rejected_late = rejected_q[RecordDelay-1];

  // Count a crossing whose leading object reaches the threshold, a threshold of 0 acting as 1
  always_comb begin
    for (int unsigned class_index = 0; class_index < RateClasses; class_index++) begin
      hit[class_index] = et_late[class_index] != '0 &&
          et_late[class_index] >= threshold_q[class_index];
    end
    hit[RateL1a] = l1a_q[L1aDelay-1];
    hit[RateEvents] = event_q[EventDelay-1];
    hit[RateDropped] = dropped_i;
    hit[RateBusy] = busy_q[BusyDelay-1];
  end

  // Add one per hit, or the crossing's rejected deposits
  always_comb begin
    for (int unsigned index = 0; index <= RateBusy; index++) begin
      amount[index] = count_t'(hit[index]);
    end
    amount[RateRejectEcal] = count_t'(rejected_late[0]);
    amount[RateRejectHcal] = count_t'(rejected_late[1]);
  end

  // Close the interval on the BC0 that ends its last orbit. This edge is the specified copy edge,
  // CountEdges after the BC0 is sampled at the ports, so a change of any delay moves it.
  assign close = bc0_late && orbits_q == last_orbit_q;
  assign next_last_orbit = (settings_delay_q[SettingsDelay-1].interval == '0) ? '0 :
      settings_delay_q[SettingsDelay-1].interval - 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      orbits_q     <= '0;
      last_orbit_q <= RateIntervalReset - 1'b1;
      threshold_q  <= '0;
      intervals_q  <= '0;
    end else if (close) begin
      orbits_q     <= '0;
      last_orbit_q <= next_last_orbit;
      threshold_q  <= settings_delay_q[SettingsDelay-1].threshold;
      intervals_q  <= intervals_q + 1'b1;
    end else if (bc0_late) begin
      orbits_q <= orbits_q + 1'b1;
    end
  end

  // Count with saturation, the count at the closing edge going into the result
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q  <= '0;
      result_q <= '0;
    end else begin
      for (int unsigned index = 0; index < RateResults; index++) begin
        logic [RateCountWidth:0] sum;
        count_t next;
        sum  = {1'b0, count_q[index]} + {1'b0, amount[index]};
        next = sum[RateCountWidth] ? '1 : sum[RateCountWidth-1:0];
        if (close) begin
          result_q[index] <= next;
          count_q[index]  <= '0;
        end else begin
          count_q[index] <= next;
        end
      end
    end
  end

  // Select the read value
  always_comb begin
    rdata_o = '0;
    case (select_i)
      LocalRateInterval:   rdata_o[RateIntervalWidth-1:0] = settings_q.interval;
      LocalRateJetThr:     rdata_o[EtWidth-1:0] = settings_q.threshold[RateJet];
      LocalRateEgThr:      rdata_o[EtWidth-1:0] = settings_q.threshold[RateEgamma];
      LocalRateTauThr:     rdata_o[EtWidth-1:0] = settings_q.threshold[RateTau];
      LocalRateStatus:     rdata_o[RateStatusWidth-1:0] = intervals_q;
      LocalRateJet:        rdata_o = result_q[RateJet];
      LocalRateEgamma:     rdata_o = result_q[RateEgamma];
      LocalRateTau:        rdata_o = result_q[RateTau];
      LocalRateL1a:        rdata_o = result_q[RateL1a];
      LocalRateEvents:     rdata_o = result_q[RateEvents];
      LocalRateDropped:    rdata_o = result_q[RateDropped];
      LocalRateBusy:       rdata_o = result_q[RateBusy];
      LocalRateRejectEcal: rdata_o = result_q[RateRejectEcal];
      LocalRateRejectHcal: rdata_o = result_q[RateRejectHcal];
      default:             rdata_o = '0;
    endcase
  end

endmodule

// Interference lane schedule properties

module imf_ifm_lanes_props
  import imf_ifm_pkg::*;
#(
    parameter int unsigned Slots  = DelaySets,
    parameter int unsigned Period = SetPeriod
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               rx_first_i,
    input logic          [          SetW-1:0] rx_data_i,
    input imf_ifm_beat_t                      beat_o,
    input logic                               take,
    input logic                               take_q,
    input logic          [          SetW-1:0] data_q,
    input logic                               set_first_q,
    input logic          [ $clog2(Slots)-1:0] set_slot_q,
    input logic          [ $clog2(Slots)-1:0] wr_ptr_q,
    input logic          [$clog2(Period)-1:0] take_gap_q
);

  localparam int unsigned IndexW = $clog2(Slots);
  localparam int unsigned AgeW = 4;
  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam logic [AgeW-1:0] FirstAge = AgeW'(BeatStart);
  localparam logic [AgeW-1:0] LastAge = AgeW'(BeatStart + LaneStreams - 1);

  // Set as taken
  typedef struct packed {
    logic [SetW-1:0]   data;
    logic              first;
    logic [IndexW-1:0] slot;
  } set_t;

  logic [AgeW-1:0] age_q;
  logic [AgeW-1:0] prev_age_q;
  set_t set_q;
  set_t prev_q;
  logic [IndexW-1:0] slot_q;
  logic newest;
  logic older;
  set_t sent;
  logic [AgeW-1:0] sent_age;
  logic [BeatW-1:0] sent_beat;
  logic [NumLanes-1:0][SampleW-1:0] sent_samples;

  // Age the last two takes, in edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q      <= AgeMax;
      prev_age_q <= AgeMax;
      set_q      <= '0;
      prev_q     <= '0;
      slot_q     <= '0;
    end else begin
      if (take) begin
        age_q      <= AgeW'(1);
        prev_age_q <= (age_q == AgeMax) ? AgeMax : age_q + AgeW'(1);
        set_q      <= '{data: rx_data_i, first: rx_first_i, slot: slot_q};
        prev_q     <= set_q;
        slot_q     <= slot_q + IndexW'(1);
      end else begin
        age_q      <= (age_q == AgeMax) ? AgeMax : age_q + AgeW'(1);
        prev_age_q <= (prev_age_q == AgeMax) ? AgeMax : prev_age_q + AgeW'(1);
      end
    end
  end

  // Pick the set whose beat is due in this clock
  assign newest    = (age_q >= FirstAge) && (age_q <= LastAge);
  assign older     = (prev_age_q >= FirstAge) && (prev_age_q <= LastAge);
  assign sent      = newest ? set_q : prev_q;
  assign sent_age  = newest ? age_q : prev_age_q;
  assign sent_beat = BeatW'(sent_age - FirstAge);

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      sent_samples[lane] = sent.data[(lane*LaneStreams+int'(sent_beat))*SampleW+:SampleW];
    end
  end

  // Issue beat i of a set taken at u at u + 2 + i, stream i on lane 0 and stream i + 8 on lane 1
  LanesBeatDue_A :
  assert property (@(posedge clk_i) !rst_ni || beat_o.valid == (newest || older));
  LanesBeatNumber_A :
  assert property (@(posedge clk_i) !rst_ni || !beat_o.valid || beat_o.beat == sent_beat);
  LanesBeatSamples_A :
  assert property (@(posedge clk_i) !rst_ni || !beat_o.valid || beat_o.sample == sent_samples);
  LanesBeatSet_A :
  assert property (@(posedge clk_i)
      !rst_ni || !beat_o.valid || (beat_o.first == sent.first && beat_o.slot == SlotW'(sent.slot)));

  // Finish the beats of a set before the beats of the next one start
  LanesOneSetAtOnce_A :
  assert property (@(posedge clk_i) !rst_ni || !(newest && older));

  // Restate the schedule as a sequence for simulation
`ifndef FORMAL
  for (genvar i = 0; i < LaneStreams; i++) begin : g_beat
    LanesBeatAfterTake_S :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take |-> ##(BeatStart + i) beat_o.valid && beat_o.beat == BeatW'(i) &&
                 beat_o.sample[0] == $past(
        rx_data_i[i*SampleW+:SampleW], BeatStart + i
    ) && beat_o.sample[1] == $past(
        rx_data_i[(i+LaneStreams)*SampleW+:SampleW], BeatStart + i
    ));
  end
`endif

  // Tie the input register to the last take, so that the induction closes
  LanesRegisterLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || age_q == AgeMax || (data_q == set_q.data && set_first_q == set_q.first &&
                                      set_slot_q == set_q.slot && take_q == (age_q == AgeW'(1))));
  LanesSpacingLemma_A :
  assert property (@(posedge clk_i)
      !rst_ni || (wr_ptr_q == slot_q &&
                  (prev_age_q == AgeMax || int'(prev_age_q) >= int'(age_q) + int'(Period)) &&
                  take_gap_q == ((age_q >= AgeW'(Period)) ? '0 : $clog2(
      Period
  )'(Period - age_q))));

endmodule

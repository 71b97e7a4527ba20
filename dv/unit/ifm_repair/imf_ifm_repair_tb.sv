// Repair lanes unit testbench

`timescale 1ns / 1ps

module imf_ifm_repair_tb;
  import imf_ifm_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam int DistEdge = MaskEdge + 1;
  localparam int Sets = 4000;
  localparam int ReportLimit = 20;
  localparam int ResetSet = Sets / 2;

  logic                              clk;
  logic                              rst_n;
  imf_ifm_dist_t                     dist_in;
  logic             [      SetW-1:0] word;
  imf_ifm_summary_t                  summary;
  logic                              out_valid;
  logic                              out_first;
  logic                              out_last;
  logic             [      SetW-1:0] out_data;
  logic             [NumStreams-1:0] out_mask;
  logic                              out_interfered;
  logic                              out_unrepairable;

  imf_ifm_repair u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .dist_i            (dist_in),
      .word_i            (word),
      .summary_i         (summary),
      .out_valid_o       (out_valid),
      .out_first_o       (out_first),
      .out_last_o        (out_last),
      .out_data_o        (out_data),
      .out_mask_o        (out_mask),
      .out_interfered_o  (out_interfered),
      .out_unrepairable_o(out_unrepairable)
  );

  initial clk = 1'b0;
  always #1.042 clk = ~clk;

  // One output set with its expected result
  typedef struct {
    int                                 u;
    bit                                 lost;
    imf_ifm_dist_t                      fields;
    logic [NumStreams-1:0][SampleW-1:0] word;
    bit                                 interfered;
    bit                                 unrepairable;
    logic [NumStreams-1:0][SampleW-1:0] expected;
  } set_t;

  set_t        sets                [          Sets];
  int          dist_at             [int];
  int          word_at             [int];
  int          summary_at          [int];
  int          out_at              [int];
  int          taper_ref           [  TaperEntries];
  int unsigned tapered             [TaperMaxCode+1];
  int unsigned errors = 0;
  int unsigned outputs_checked = 0;
  int          reset_edge;
  string       test_name;
  int          seed;
  bit          dense;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ReportLimit) $display("ERROR %0t: %s", $time, message);
  endfunction

  // Weight of one sample, from the raised cosine with a real cos
  function automatic int weight(input bit repair_en, input bit masked, input int distance,
                                input int taper);
    int length;
    if (!repair_en) return 1 << WeightFracW;
    if (masked) return 0;
    length = (taper == 0) ? 0 : 1 << (taper - 1);
    if (distance < length) return taper_ref[distance*MaxTaper/length];
    return 1 << WeightFracW;
  endfunction

  // Space the sets eight clocks or more apart
  function automatic int spacing();
    if (dense || $urandom_range(2) != 0) return SetPeriod;
    return SetPeriod + int'($urandom_range(12));
  endfunction

  // Repaired sample, floor((x w + 2^14) / 2^15)
  function automatic logic [SampleW-1:0] repaired(input logic [SampleW-1:0] x, input int w);
    longint product;
    product = longint'($signed(x)) * longint'(w) + (longint'(1) << (WeightFracW - 1));
    return SampleW'(product >>> WeightFracW);
  endfunction

  // Draw a sample, with the extremes often
  function automatic logic [SampleW-1:0] sample ();
    case ($urandom_range(
        7
    ))
      0: return 16'h8000;
      1: return 16'h7FFF;
      2: return 16'hFFFF;
      default: return SampleW'($urandom);
    endcase
  endfunction

  // Draw one set and compute its output
  function automatic void draw_set(input int n, input int u);
    set_t set;
    int   density;
    set.u                     = u;
    set.lost                  = 1'b0;
    set.fields                = '0;
    set.fields.valid          = 1'b1;
    set.fields.first          = $urandom_range(3) == 0;
    set.fields.last           = $urandom_range(3) == 0;
    set.fields.length         = WinLenW'($urandom);
    set.fields.cfg.repair_en  = $urandom_range(3) != 0;
    set.fields.cfg.taper      = TaperW'($urandom_range(TaperMaxCode));
    set.fields.cfg.max_masked = MaskCountW'($urandom);
    set.interfered            = 1'($urandom_range(1));
    set.unrepairable          = 1'($urandom_range(1));
    density                   = $urandom_range(4);
    for (int s = 0; s < NumStreams; s++) begin
      set.word[s] = sample ();
      set.fields.masked[s] = $urandom_range(7) < density;
      if (set.fields.masked[s]) begin
        // A masked stream may come with any distance
        set.fields.distance[s] = ($urandom_range(3) == 0) ? DistW'($urandom_range(MaxTaper)) : '0;
      end else if ($urandom_range(3) == 0) begin
        set.fields.distance[s] = DistNone;
      end else begin
        set.fields.distance[s] = DistW'($urandom_range(1, MaxTaper - 1));
      end
      set.expected[s] = repaired(
          set.word[s],
          weight(
              set.fields.cfg.repair_en,
              set.fields.masked[s],
              int'(set.fields.distance[s]),
              int'(set.fields.cfg.taper))
      );
      if (set.fields.cfg.repair_en && !set.fields.masked[s] && weight(
              1'b1, 1'b0, int'(set.fields.distance[s]), int'(set.fields.cfg.taper)
          ) != (1 << WeightFracW)) begin
        tapered[set.fields.cfg.taper]++;
      end
    end
    sets[n] = set;
  endfunction

  // Check every output port against the set due at the next edge
  task automatic check_outputs(input int next_edge);
    if (out_at.exists(next_edge) && !sets[out_at[next_edge]].lost) begin
      set_t set;
      set = sets[out_at[next_edge]];
      outputs_checked++;
      if (out_valid !== 1'b1) fail($sformatf("no output for the set of edge %0d", set.u));
      if (out_first !== set.fields.first) fail($sformatf("first of edge %0d", set.u));
      if (out_last !== set.fields.last) fail($sformatf("last of edge %0d", set.u));
      if (out_mask !== set.fields.masked) fail($sformatf("mask of edge %0d", set.u));
      if (out_interfered !== (set.fields.last && set.interfered))
        fail($sformatf("interfered of edge %0d", set.u));
      if (out_unrepairable !== (set.fields.last && set.unrepairable))
        fail($sformatf("unrepairable of edge %0d", set.u));
      for (int s = 0; s < NumStreams; s++) begin
        if (out_data[s*SampleW+:SampleW] !== set.expected[s]) begin
          fail($sformatf(
               "edge %0d stream %0d: x %0d taper %0d repair %0d mask %0d distance %0d gave %0d, expected %0d",
               set.u,
               s,
               $signed(
                   set.word[s]
               ),
               set.fields.cfg.taper,
               set.fields.cfg.repair_en,
               set.fields.masked[s],
               set.fields.distance[s],
               $signed(
                   out_data[s*SampleW+:SampleW]
               ),
               $signed(
                   set.expected[s]
               )
               ));
        end
      end
    end else begin
      if ({out_valid, out_first, out_last, out_data, out_mask, out_interfered, out_unrepairable}
          !== '0) begin
        fail($sformatf("outputs not quiet before edge %0d", next_edge));
      end
    end
  endtask

  initial begin
    int u;
    int edge_count;
    int end_edge;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "repair_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    dense = test_name == "repair_dense";

    // Build the reference table from the cosine
    for (int i = 0; i < TaperEntries; i++) begin
      taper_ref[i] = int'($floor(32768.0 * (1.0 - $cos(Pi * i / 32.0)) / 2.0 + 0.5));
      if (u_dut.TaperTable[i] !== WeightW'(taper_ref[i]))
        fail($sformatf("table entry %0d is %0d, expected %0d", i, u_dut.TaperTable[i], taper_ref[i]
             ));
    end

    // Schedule the sets, eight or more clocks apart, with a reset half way
    u = 4;
    for (int n = 0; n < Sets; n++) begin
      if (n == ResetSet) begin
        reset_edge = u + 12;
        u += 40;
      end
      draw_set(n, u);
      dist_at[u+DistEdge] = n;
      summary_at[u+SummaryEdge] = n;
      out_at[u+Latency] = n;
      for (int e = WordFirst; e <= WordLast; e++) word_at[u+e] = n;
      u += spacing();
    end

    // Lose the sets whose output falls in or after the reset
    for (int n = 0; n < ResetSet; n++) begin
      sets[n].lost = sets[n].u + Latency >= reset_edge;
    end
    end_edge = u + Latency + 4;
    $display("%s: %0d sets to edge %0d, reset at edge %0d, seed %0d", test_name, Sets, end_edge,
             reset_edge, seed);

    // Reset
    dist_in    = '0;
    word    = 'x;
    summary = '0;
    rst_n   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Drive the inputs for the next edge and check the outputs it will see
    edge_count = 0;
    while (edge_count < end_edge) begin
      int next_edge;
      next_edge = edge_count + 1;
      if (rst_n) begin
        check_outputs(next_edge);
      end else if ({out_valid, out_first, out_last, out_data, out_mask, out_interfered,
                    out_unrepairable} !== '0) begin
        fail("outputs not low in reset");
      end
      rst_n   = !(next_edge >= reset_edge && next_edge < reset_edge + 3);
      dist_in = dist_at.exists(next_edge) ? sets[dist_at[next_edge]].fields : '0;
      summary = '0;
      if (summary_at.exists(next_edge)) begin
        summary.valid        = 1'b1;
        summary.interfered   = sets[summary_at[next_edge]].interfered;
        summary.unrepairable = sets[summary_at[next_edge]].unrepairable;
      end
      if (word_at.exists(next_edge)) begin
        word = sets[word_at[next_edge]].word;
      end else begin
        // Leave nothing useful on the port outside the word's clocks
        word = ($urandom_range(1) == 0) ? 'x : {8{$urandom}};
      end
      @(posedge clk);
      edge_count = next_edge;
      @(negedge clk);
    end

    // Every taper code must have shaped some samples
    for (int code = 2; code <= TaperMaxCode; code++) begin
      if (tapered[code] == 0) fail($sformatf("taper code %0d shaped no sample", code));
    end
    $display("%s: %0d outputs checked, tapered samples per code %0p", test_name, outputs_checked,
             tapered);
    if (outputs_checked < Sets - 4) fail($sformatf("only %0d outputs checked", outputs_checked));
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors);
      $fatal(1, "repair bench failed");
    end
    $finish;
  end

endmodule

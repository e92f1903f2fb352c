// =============================================================================
// tq_outsort_rank_fv.sv : formal harness for the ranking core
// =============================================================================
module tq_outsort_rank_fv #(
    parameter int NCAND = 5,
    parameter int NSLOT = 3,
    parameter int NREF = 2,
    parameter int KEY_W = 2,
    parameter int DATA_W = 1,
    parameter int META_W = 1,
    // second core, two lanes a cycle over four slots
    parameter int NSLOT2 = 4,
    parameter int NLANE2 = 2,
    parameter int GROUP2_W = $clog2(NSLOT2 / NLANE2 + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic [       NCAND-1:0] elig_in,
    input logic [ NCAND*KEY_W-1:0] key_in,
    input logic [NCAND*DATA_W-1:0] data_in,
    input logic [      META_W-1:0] meta_in,
    input logic [    GROUP2_W-1:0] group2
);

  localparam int NSTEP = (NCAND + NREF - 1) / NREF;
  localparam int LAT = NSTEP + 2;
  localparam int CNT_W = $clog2(NCAND + 1);
  localparam int NGROUP2 = NSLOT2 / NLANE2;

  logic                    done;
  logic [       NCAND-1:0] elig_out;
  logic [ NCAND*KEY_W-1:0] key_out;
  logic [NCAND*DATA_W-1:0] data_out;
  logic [      META_W-1:0] meta_out;
  logic [ NSLOT*NCAND-1:0] slot_sel;
  logic [       NSLOT-1:0] slot_valid;
  logic [       CNT_W-1:0] trunc;

  // Every slot in one group, so slot_sel is the whole slot matrix.
  tq_outsort_rank #(
      .NCAND (NCAND),
      .NSLOT (NSLOT),
      .NLANE (NSLOT),
      .NREF  (NREF),
      .KEY_W (KEY_W),
      .DATA_W(DATA_W),
      .META_W(META_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .elig_in   (elig_in),
      .key_in    (key_in),
      .data_in   (data_in),
      .meta_in   (meta_in),
      .group     ('0),
      .done      (done),
      .elig_out  (elig_out),
      .key_out   (key_out),
      .data_out  (data_out),
      .meta_out  (meta_out),
      .lane_sel  (slot_sel),
      .lane_valid(slot_valid),
      .trunc     (trunc)
  );

  // Several groups, one picked by a free input on every cycle.
  logic                    done2;
  logic [NLANE2*NCAND-1:0] lane_sel2;
  logic [      NLANE2-1:0] lane_valid2;

  tq_outsort_rank #(
      .NCAND  (NCAND),
      .NSLOT  (NSLOT2),
      .NLANE  (NLANE2),
      .NREF   (NREF),
      .KEY_W  (KEY_W),
      .DATA_W (DATA_W),
      .META_W (META_W),
      .GROUP_W(GROUP2_W)
  ) dut_group (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .elig_in   (elig_in),
      .key_in    (key_in),
      .data_in   (data_in),
      .meta_in   (meta_in),
      .group     (group2),
      .done      (done2),
      .elig_out  (),
      .key_out   (),
      .data_out  (),
      .meta_out  (),
      .lane_sel  (lane_sel2),
      .lane_valid(lane_valid2),
      .trunc     ()
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset on the first cycle, then free.  Starts come at least NSTEP + 1
  // cycles apart, as the scheduler issues them every 8 cycles.
  logic       init = 1'b1;
  logic [3:0] gap;

  always_ff @(posedge clk) begin
    init <= 1'b0;
    if (!rst_n) gap <= 4'hf;
    else gap <= start ? 4'd1 : (gap == 4'hf ? gap : gap + 4'd1);
  end

  always_comb begin
    if (init) assume (!rst_n);
    if (rst_n && int'(gap) <= NSTEP) assume (!start);
    assume (int'(group2) < NGROUP2);
  end

  // ===========================================================================
  // Inputs of each start, delayed to its done cycle
  // ===========================================================================
  logic [LAT-1:0]                   hist_start;
  logic [LAT-1:0][       NCAND-1:0] hist_elig;
  logic [LAT-1:0][ NCAND*KEY_W-1:0] hist_key;
  logic [LAT-1:0][NCAND*DATA_W-1:0] hist_data;
  logic [LAT-1:0][      META_W-1:0] hist_meta;

  always_ff @(posedge clk) begin
    if (!rst_n) hist_start <= '0;
    else hist_start <= {hist_start[LAT-2:0], start};
    hist_elig <= {hist_elig[LAT-2:0], elig_in};
    hist_key  <= {hist_key[LAT-2:0], key_in};
    hist_data <= {hist_data[LAT-2:0], data_in};
    hist_meta <= {hist_meta[LAT-2:0], meta_in};
  end

  // ===========================================================================
  // Reference ranks
  // ===========================================================================
  logic [      NCAND-1:0]            exp_elig;
  logic [NCAND*KEY_W-1:0]            exp_key;
  logic [      NCAND-1:0][CNT_W-1:0] exp_rank;
  logic [      CNT_W-1:0]            exp_count;

  assign exp_elig = hist_elig[LAT-1];
  assign exp_key  = hist_key[LAT-1];

  always_comb begin
    exp_count = '0;
    for (int a = 0; a < NCAND; a++) begin
      exp_rank[a] = '0;
      exp_count   = exp_count + CNT_W'(exp_elig[a]);
      for (int b = 0; b < NCAND; b++) begin
        if (exp_elig[b] && (exp_key[b*KEY_W+:KEY_W] > exp_key[a*KEY_W+:KEY_W] ||
            (exp_key[b*KEY_W+:KEY_W] == exp_key[a*KEY_W+:KEY_W] && b < a)))
          exp_rank[a] = exp_rank[a] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [NSLOT-1:0][KEY_W-1:0] slot_key;
  logic [NCAND-1:0][CNT_W-1:0] hits;

  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      slot_key[s] = '0;
      for (int a = 0; a < NCAND; a++)
      if (slot_sel[s*NCAND+a]) slot_key[s] = slot_key[s] | key_out[a*KEY_W+:KEY_W];
    end
    for (int a = 0; a < NCAND; a++) begin
      hits[a] = '0;
      for (int s = 0; s < NSLOT; s++) hits[a] = hits[a] + CNT_W'(slot_sel[s*NCAND+a]);
    end
  end

  always_comb begin
    if (!init) begin
      // fixed latency
      assert (done == hist_start[LAT-1]);

      if (done) begin
        // the region ranked is the region started
        assert (key_out == exp_key);
        assert (elig_out == exp_elig);
        assert (data_out == hist_data[LAT-1]);
        assert (meta_out == hist_meta[LAT-1]);

        // rank below NSLOT: exactly once, in its own slot; otherwise truncated
        for (int a = 0; a < NCAND; a++) begin
          assert (int'(hits[a]) == ((exp_elig[a] && int'(exp_rank[a]) < NSLOT) ? 1 : 0));
          for (int s = 0; s < NSLOT; s++)
          assert (slot_sel[s*NCAND+a] == (exp_elig[a] && int'(exp_rank[a]) == s));
        end
        assert (int'(trunc) == (int'(exp_count) > NSLOT ? int'(exp_count) - NSLOT : 0));

        // slots packed and pT non-increasing
        for (int s = 0; s < NSLOT; s++) begin
          assert (slot_valid[s] == (s < int'(exp_count)));
          if (s > 0 && slot_valid[s]) assert (slot_key[s-1] >= slot_key[s]);
        end
      end
    end
  end

  // lanes of the picked group
  always_comb begin
    if (!init) begin
      assert (done2 == done);
      if (done2) begin
        for (int i = 0; i < NLANE2; i++) begin
          for (int a = 0; a < NCAND; a++)
          assert (lane_sel2[i*NCAND+a] ==
                  (exp_elig[a] && int'(exp_rank[a]) == int'(group2) * NLANE2 + i));
          assert (lane_valid2[i] == (int'(group2) * NLANE2 + i < int'(exp_count)));
        end
      end
    end
  end

  // reachability of the interesting cases
  always_comb begin
    if (!init) begin
      cover (done && trunc != 0);
      cover (done && slot_valid[NSLOT-1] && slot_key[0] == slot_key[NSLOT-1]);
      cover (done && hist_start[LAT-1] && $countones(exp_elig) == 1);
      cover (done2 && int'(group2) == NGROUP2 - 1 && lane_valid2[NLANE2-1]);
    end
  end

endmodule

// Serial add-compare-select Viterbi over one sub-block window with register-exchange survivors.

// TIE KEY
// The reference and the lemmas compare tied paths with the same key. The
// package sits in this file so that every reader of the reference, the unit
// testbench included, gets it without a file-list change.
package nrx_mlse_viterbi_key_pkg;

  virtual class key #(
      parameter int unsigned SubBlock = 2
  );
    localparam int unsigned Slots = 3 * SubBlock;
    localparam int unsigned Keys = SubBlock + 1;

    typedef logic [Slots-1:0][1:0] path_t;
    typedef int unsigned priority_t[Keys];

    // Window positions compared on a tie: the entry state, the last own state,
    // then the tree midpoints root first and left to right within a level.
    static function automatic priority_t positions();
      priority_t   order;
      int unsigned count;
      int unsigned span;
      order[0] = SubBlock - 1;
      order[1] = 2 * SubBlock - 1;
      count    = 2;
      span     = SubBlock;
      while (span > 1) begin
        for (int unsigned low = 0; low < SubBlock; low += span) begin
          order[count] = SubBlock - 1 + low + span / 2;
          count++;
        end
        span = span / 2;
      end
      return order;
    endfunction

    localparam priority_t Order = positions();

    // Positions past the current slot are zero in both paths, so they compare equal.
    static function automatic logic less(path_t first, path_t second);
      for (int n = 0; n < Keys; n++) begin
        if (first[Order[n]] != second[Order[n]]) begin
          return first[Order[n]] < second[Order[n]];
        end
      end
      return 1'b0;
    endfunction
  endclass

endpackage

module nrx_mlse_viterbi_ref #(
    parameter int unsigned SubBlock = 4,
    parameter int unsigned BranchW  = 8,
    parameter int unsigned SumW     = $clog2(3 * SubBlock * ((1 << BranchW) - 1) + 1)
) (
    input  logic [3*SubBlock-1:0][3:0][3:0][BranchW-1:0] metric_i,  // [slot][previous][current]
    output logic [  SubBlock-1:0][1:0]                   symbol_o,
    // trellis for the proof lemmas
    output logic [3*SubBlock-1:0][3:0][   SumW-1:0]      metric_o,
    output logic [3*SubBlock-1:0][3:0][3*SubBlock-1:0][1:0] path_o,
    output logic [      SumW-1:0]                        best_o,
    output logic [3*SubBlock-1:0][1:0]                   survivor_o
);

  localparam int unsigned Slots = 3 * SubBlock;

  typedef logic [Slots-1:0][1:0] path_t;

  typedef nrx_mlse_viterbi_key_pkg::key#(SubBlock) key_t;

  // ADD-COMPARE-SELECT
  // metric_o[t][j] and path_o[t][j] are the survivor of state j after slot t,
  // with the path zero past slot t.
  always_comb begin
    logic  [     3:0][SumW-1:0] metric;
    path_t [     3:0]           path;
    logic  [     3:0][SumW-1:0] next_metric;
    path_t [     3:0]           next_path;
    logic  [SumW-1:0]           candidate;
    path_t                      candidate_path;
    metric = '0;
    path   = '0;
    for (int t = 0; t < Slots; t++) begin
      for (int j = 0; j < 4; j++) begin
        next_metric[j] = '1;
        next_path[j]   = '0;
        for (int i = 0; i < 4; i++) begin
          candidate         = metric[i] + SumW'(metric_i[t][i][j]);
          candidate_path    = path[i];
          candidate_path[t] = 2'(j);
          if (i == 0 || candidate < next_metric[j] || (candidate == next_metric[j] && key_t::less(
                  candidate_path, next_path[j]
              ))) begin
            next_metric[j] = candidate;
            next_path[j]   = candidate_path;
          end
        end
      end
      metric      = next_metric;
      path        = next_path;
      metric_o[t] = metric;
      path_o[t]   = path;
    end
  end

  // END STATE
  always_comb begin
    best_o     = metric_o[Slots-1][0];
    survivor_o = path_o[Slots-1][0];
    for (int j = 1; j < 4; j++) begin
      if (metric_o[Slots-1][j] < best_o || (metric_o[Slots-1][j] == best_o && key_t::less(
              path_o[Slots-1][j], survivor_o
          ))) begin
        best_o     = metric_o[Slots-1][j];
        survivor_o = path_o[Slots-1][j];
      end
    end
    for (int k = 0; k < SubBlock; k++) begin
      symbol_o[k] = survivor_o[SubBlock+k];
    end
  end

endmodule

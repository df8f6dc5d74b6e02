// Full-adder reduction of a set of rows to one sum row and one carry row.
module nrx_csa_reduce #(
    parameter int unsigned Rows = 3,
    parameter int unsigned SumW = 24
) (
    input  logic [Rows-1:0][SumW-1:0] rows_i,
    output logic [SumW-1:0]           sum_o,
    output logic [SumW-1:0]           carry_o
);

  // LEVELS
  function automatic int unsigned reduce_levels(int unsigned row_count);
    int unsigned count;
    int unsigned levels;
    count  = row_count;
    levels = 0;
    while (count > 2) begin
      count  = 2 * (count / 3) + count % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = reduce_levels(Rows);
  localparam int unsigned WorkRows = 3 * ((Rows + 2) / 3);

  typedef logic [SumW-1:0] row_t;

  // WALLACE REDUCTION
  // Full adders take the rows three at a time until a sum and a carry row
  // are left.
  row_t level_rows[Levels+1][WorkRows];

  always_comb begin
    int unsigned count;
    int unsigned next_count;

    for (int level = 0; level <= Levels; level++) begin
      for (int r = 0; r < WorkRows; r++) level_rows[level][r] = '0;
    end
    for (int r = 0; r < Rows; r++) level_rows[0][r] = rows_i[r];
    count = Rows;
    for (int level = 0; level < int'(Levels); level++) begin
      next_count = 0;
      for (int t = 0; t < WorkRows / 3; t++) begin
        if (3 * t + 2 < count) begin
          level_rows[level+1][2*t] = level_rows[level][3*t] ^ level_rows[level][3*t+1] ^
              level_rows[level][3*t+2];
          level_rows[level+1][2*t+1] = ((level_rows[level][3*t] & level_rows[level][3*t+1]) |
                                        (level_rows[level][3*t] & level_rows[level][3*t+2]) |
                                        (level_rows[level][3*t+1] & level_rows[level][3*t+2])) << 1;
          next_count = next_count + 2;
        end else if (3 * t < count) begin
          level_rows[level+1][2*t]   = level_rows[level][3*t];
          level_rows[level+1][2*t+1] = level_rows[level][3*t+1];
          next_count                 = next_count + count - 3 * t;
        end
      end
      count = next_count;
    end
  end

  assign sum_o   = level_rows[Levels][0];
  assign carry_o = level_rows[Levels][1];

  // ASSERTIONS
  if (Rows < 1 || SumW < 1) begin : g_size_check
    $error("nrx_csa_reduce: needs at least one row of at least one bit");
  end

endmodule

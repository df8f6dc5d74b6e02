// Serial 1-tap PAM4 DFE over one word, slot after slot.
module nrx_dfe_serial_ref #(
    parameter int unsigned PAR = 8
) (
    input  logic [    1:0]           seed_i,
    input  logic [PAR-1:0][7:0]      y_i,
    input  logic [    3:0][2:0][9:0] spec_threshold_i,
    input  logic [    9:0]           margin_i,
    output logic [PAR-1:0][1:0]      symbol_o,
    output logic [PAR-1:0]           flag_o
);

  // SLICER UNDER EACH PREVIOUS SYMBOL
  // The slicer is evaluated for all four previous symbols and the chain below
  // picks one. This is the serial DFE, and it keeps the comparators out of the
  // chain, which the proof needs to finish.
  logic [PAR-1:0][3:0][1:0] level;
  logic [PAR-1:0][3:0]      near;

  always_comb begin
    for (int k = 0; k < PAR; k++) begin
      for (int h = 0; h < 4; h++) begin
        logic signed [11:0] sample;
        logic signed [11:0] threshold;
        logic signed [11:0] distance;

        level[k][h] = '0;
        near[k][h]  = 1'b0;
        sample      = 12'($signed(y_i[k]));
        for (int m = 0; m < 3; m++) begin
          threshold = 12'($signed(spec_threshold_i[h][m]));
          if (sample > threshold) begin
            level[k][h] = level[k][h] + 2'd1;
          end
          distance = sample - threshold;
          if (distance < 0) begin
            distance = -distance;
          end
          if (distance < $signed({2'b00, margin_i})) begin
            near[k][h] = 1'b1;
          end
        end
      end
    end
  end

  // DECISION CHAIN
  always_comb begin
    logic [1:0] previous;

    previous = seed_i;
    for (int k = 0; k < PAR; k++) begin
      symbol_o[k] = level[k][previous];
      flag_o[k]   = near[k][previous];
      previous    = symbol_o[k];
    end
  end

endmodule

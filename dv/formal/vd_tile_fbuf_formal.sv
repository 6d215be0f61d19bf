// Formal top with one feature-buffer check for each bank count.
module vd_tile_fbuf_formal (
    input wire clk,
    input wire rst_n
);

  // Each bank count gets its own copy of the feature buffer, each driven by its own free inputs.
  genvar index;
  generate
    for (index = 0; index < 4; index = index + 1) begin : g_count
      localparam BANKS = (index == 3) ? 6 : index + 2;

      // FREE INPUTS
      wire abort;
      wire tj_valid;
      wire [5:0] tj_features;
      wire [3:0] tj_r0;
      wire tj_diag;
      wire tj_project;
      wire [8:0] tj_cols;
      wire [15:0] tj_samples;
      wire fe_valid;
      wire [255:0] fe_data;
      wire [3:0] fe_beats;
      wire fe_first;
      wire fe_last;
      wire dn_valid;
      wire [255:0] dn_data;
      wire dn_err;
      wire dn_last;
      wire sample_release;
      wire rd_ahead_valid;
      wire [4:0] rd_ahead_row;
      wire [3:0] rd_ahead_beat;

      vd_tile_fbuf_check #(
          .FEATURE_BANKS(BANKS)
      ) u_check (
          .clk(clk),
          .rst_n(rst_n),
          .abort(abort),
          .tj_valid(tj_valid),
          .tj_features(tj_features),
          .tj_r0(tj_r0),
          .tj_diag(tj_diag),
          .tj_project(tj_project),
          .tj_cols(tj_cols),
          .tj_samples(tj_samples),
          .fe_valid(fe_valid),
          .fe_data(fe_data),
          .fe_beats(fe_beats),
          .fe_first(fe_first),
          .fe_last(fe_last),
          .dn_valid(dn_valid),
          .dn_data(dn_data),
          .dn_err(dn_err),
          .dn_last(dn_last),
          .sample_release(sample_release),
          .rd_ahead_valid(rd_ahead_valid),
          .rd_ahead_row(rd_ahead_row),
          .rd_ahead_beat(rd_ahead_beat)
      );
    end
  endgenerate

endmodule

// Low-half carry of mutant 117 against the unchanged varint decoder.
`include "vd_defines.vh"

module m117_check (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     abort,
    input wire                     rec_valid,
    input wire [              4:0] rec_lane,
    input wire [  `VD_BYTES_W-1:0] rec_bytes,
    input wire [    `VD_LEN_W-1:0] rec_items,
    input wire                     rec_shared,
    input wire                     beat_valid,
    input wire [`VD_BUSDATA_W-1:0] beat_data,
    input wire                     beat_err,
    input wire                     dec_ready
);

  // UNCHANGED DECODER
  vd_fetch_varint dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .idle      (),
      .rec_valid (rec_valid),
      .rec_ready (),
      .rec_lane  (rec_lane),
      .rec_bytes (rec_bytes),
      .rec_items (rec_items),
      .rec_shared(rec_shared),
      .beat_valid(beat_valid),
      .beat_room (),
      .beat_data (beat_data),
      .beat_err  (beat_err),
      .dec_valid (),
      .dec_ready (dec_ready),
      .dec_key   (),
      .dec_flag  ()
  );

  // MUTANT CARRY
  // The mutant's register, with its value for a bag's first item and the unchanged load.
  reg carry_mutant;

  always @(posedge clk) begin
    if (dut.delta_valid_reg) begin
      carry_mutant <= dut.delta_first_reg ? 1'b1 : dut.low_add[32];
    end
  end

  // RESET
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always @(*) begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
  end

  // PROPERTIES
  // The upper half reads the carry only for an item that is not a bag's first.
  always @(posedge clk) begin
    if (reset_seen && dut.low_valid_reg && !dut.low_first_reg) begin
      assert (carry_mutant == dut.low_carry_reg);
    end
  end

endmodule

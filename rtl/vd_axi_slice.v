// Full-rate register slice with a skid register, registered ready and registered outputs.
module vd_axi_slice #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  // STATE
  reg              ready_reg;
  reg              out_valid_reg;
  reg  [WIDTH-1:0] out_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;

  wire             push = in_valid && ready_reg;
  // The output register takes a word whenever it is empty or draining, first from the skid.
  wire             out_load = !out_valid_reg || out_ready;
  wire             skid_load = push && !out_load;
  wire             skid_valid_next = skid_valid_reg ? !out_load : skid_load;

  // CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg      <= 1'b0;
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      ready_reg      <= !skid_valid_next;
      skid_valid_reg <= skid_valid_next;
      if (out_load) begin
        out_valid_reg <= skid_valid_reg || push;
      end
    end
  end

  // DATA
  always @(posedge clk) begin
    if (out_load) begin
      out_data_reg <= skid_valid_reg ? skid_data_reg : in_data;
    end
    if (skid_load) begin
      skid_data_reg <= in_data;
    end
  end

  assign in_ready  = ready_reg;
  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;

endmodule

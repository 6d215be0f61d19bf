// Queue of indices kept in a RAM, optionally starting with every index free.
`include "vd_defines.vh"

module vd_mshr_queue #(
    parameter COUNT   = 64,
    parameter FILL    = 1,
    parameter INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1,
    parameter COUNT_W = $clog2(COUNT + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               restart,     // back to the reset contents
    input  wire               push,
    input  wire [INDEX_W-1:0] push_index,
    output wire               head_valid,
    output wire [INDEX_W-1:0] head_index,
    input  wire               pop,
    output wire [COUNT_W-1:0] count        // indices held, head included
);

  localparam BUFFER_DEPTH = 3;
  localparam [2:0] BUFFER_LIMIT = 3'd3;
  localparam BUFFER_COUNT_W = 2;
  localparam integer LAST = COUNT - 1;
  localparam integer START = (FILL != 0) ? COUNT : 0;
  localparam [COUNT_W-1:0] FULL = COUNT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] START_COUNT = START[COUNT_W-1:0];
  localparam [INDEX_W-1:0] LAST_POSITION = LAST[INDEX_W-1:0];

  // STATE
  reg [COUNT_W-1:0] fresh_reg;  // next index never handed out
  reg [INDEX_W-1:0] write_pos_reg;
  reg [INDEX_W-1:0] read_pos_reg;
  reg [COUNT_W-1:0] stored_reg;  // indices in the RAM
  reg fetch_reg;
  reg fetch_fresh_reg;
  reg [INDEX_W-1:0] fresh_index_reg;
  reg [COUNT_W-1:0] count_reg;

  wire [BUFFER_COUNT_W-1:0] buffer_count;
  wire buffer_in_ready;
  wire [INDEX_W-1:0] ram_rd_data;
  wire fresh_left = (fresh_reg != FULL);
  wire buffer_room = buffer_in_ready && (({1'b0, buffer_count} + {2'b0, fetch_reg}) < BUFFER_LIMIT);
  wire fetch = !restart && buffer_room && (fresh_left || (stored_reg != 0));
  // No RAM access in reset, when the flags are not yet known.
  wire fetch_ram = rst_n && fetch && !fresh_left;
  wire write = rst_n && push && !restart;

  // Never-used indices go out first, which saves a sweep of the RAM after reset.
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      fresh_reg       <= (FILL != 0) ? {COUNT_W{1'b0}} : FULL;
      write_pos_reg   <= {INDEX_W{1'b0}};
      read_pos_reg    <= {INDEX_W{1'b0}};
      stored_reg      <= {COUNT_W{1'b0}};
      fetch_reg       <= 1'b0;
      fetch_fresh_reg <= 1'b0;
      count_reg       <= START_COUNT;
    end else begin
      fetch_reg       <= fetch;
      fetch_fresh_reg <= fetch && fresh_left;

      if (fetch && fresh_left) begin
        fresh_reg <= fresh_reg + 1'b1;
      end

      if (write) begin
        write_pos_reg <= (write_pos_reg == LAST_POSITION) ? {INDEX_W{1'b0}} : write_pos_reg + 1'b1;
      end
      if (fetch_ram) begin
        read_pos_reg <= (read_pos_reg == LAST_POSITION) ? {INDEX_W{1'b0}} : read_pos_reg + 1'b1;
      end

      case ({
        write, fetch_ram
      })
        2'b10:   stored_reg <= stored_reg + 1'b1;
        2'b01:   stored_reg <= stored_reg - 1'b1;
        default: stored_reg <= stored_reg;
      endcase

      case ({
        push, pop
      })
        2'b10:   count_reg <= count_reg + 1'b1;
        2'b01:   count_reg <= count_reg - 1'b1;
        default: count_reg <= count_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (fetch && fresh_left) begin
      fresh_index_reg <= fresh_reg[INDEX_W-1:0];
    end
  end

  // STORAGE
  vd_ram_1r1w #(
      .WIDTH(INDEX_W),
      .DEPTH(COUNT)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(write_pos_reg),
      .wr_data(push_index),
      .rd_en  (fetch_ram),
      .rd_addr(read_pos_reg),
      .rd_data(ram_rd_data)
  );

  // HEAD BUFFER
  vd_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (restart),
      .in_valid (fetch_reg),
      .in_ready (buffer_in_ready),
      .in_data  (fetch_fresh_reg ? fresh_index_reg : ram_rd_data),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head_index),
      .count    (buffer_count)
  );

  assign count = count_reg;

endmodule

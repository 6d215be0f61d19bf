// Weight scratchpad of the interaction tile, two banks of 32-byte words.
module vd_tile_wbuf #(
    parameter TILE_DIM = 16,
    parameter LIMIT_W  = $clog2(TILE_DIM + 1)
) (
    input  wire                  clk,
    input  wire                  rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire                  abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                  idle,
    input  wire                  job_announce,
    // load handshake and beats
    output wire                  wl_valid,
    input  wire                  wl_ready,
    input  wire                  wt_valid,
    input  wire [          10:0] wt_addr,
    input  wire [         255:0] wt_data,
    input  wire                  wt_err,
    input  wire                  wt_done,
    input  wire                  wt_done_err,
    // scheduler side
    output wire                  weights_ready,
    output wire                  weights_err,
    input  wire                  proj_done,      // the job's last projection step was issued
    // window reads, taken at the step and delivered TILE_DIM + 2 cycles later
    input  wire                  rd_valid,
    input  wire [          15:0] rd_addr,        // byte address of the window's first column
    input  wire [   LIMIT_W-1:0] rd_limit,       // columns of the window below P
    output wire [8*TILE_DIM-1:0] window,
    output wire                  reading
);

  localparam BANK_DEPTH = 1024;
  localparam PIPE_W = 16 + LIMIT_W;

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_LOAD = 2'd1;
  localparam [1:0] ST_READY = 2'd2;

  // LOAD STATE
  reg  [1:0] state_reg;
  reg  [2:0] pending_reg;  // projecting jobs taken but not yet loaded
  reg        err_reg;

  wire       wl_fire = wl_valid && wl_ready;
  wire       load_beat = wt_valid && (state_reg == ST_LOAD);

  assign wl_valid = (state_reg == ST_FREE) && (pending_reg != 3'd0) && !reading && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg   <= ST_FREE;
      pending_reg <= 3'd0;
      err_reg     <= 1'b0;
    end else begin
      pending_reg <= pending_reg + {2'd0, job_announce} - {2'd0, wl_fire};
      case (state_reg)
        ST_FREE: begin
          if (wl_fire) begin
            state_reg <= ST_LOAD;
            err_reg   <= 1'b0;
          end
        end
        ST_LOAD: begin
          if (load_beat && wt_err) begin
            err_reg <= 1'b1;
          end
          if (wt_done) begin
            state_reg <= ST_READY;
            err_reg   <= err_reg || wt_done_err;
          end
        end
        ST_READY: begin
          if (proj_done) begin
            state_reg <= ST_FREE;
          end
        end
        default: state_reg <= ST_FREE;
      endcase
    end
  end

  assign weights_ready = (state_reg == ST_READY);
  assign weights_err   = err_reg;

  // READ DELAY
  // Reads wait TILE_DIM cycles so that the window meets the row operands of its step.
  reg [PIPE_W-1:0] pipe_reg[0:TILE_DIM-1];
  reg [TILE_DIM-1:0] pipe_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      pipe_valid_reg <= {TILE_DIM{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[TILE_DIM-2:0], rd_valid};
    end
  end

  integer stage;
  always @(posedge clk) begin
    pipe_reg[0] <= {rd_addr, rd_limit};
    for (stage = 1; stage < TILE_DIM; stage = stage + 1) begin
      pipe_reg[stage] <= pipe_reg[stage-1];
    end
  end

  wire [ PIPE_W-1:0] issue = pipe_reg[TILE_DIM-1];
  wire               issue_valid = pipe_valid_reg[TILE_DIM-1];
  wire [       15:0] issue_addr = issue[LIMIT_W+:16];
  wire [LIMIT_W-1:0] issue_limit = issue[LIMIT_W-1:0];
  wire [       10:0] issue_word = issue_addr[15:5];

  // BANK REQUESTS
  // Each bank takes its request from registers of its own. Reads are worked out from the stage
  // before the issue, so these registers add no cycle. A load beat is written a cycle after it
  // arrives, which never meets a read, since reads start only after the load is done.
  wire [       10:0] early_word = pipe_reg[TILE_DIM-2][LIMIT_W+5+:11];
  wire               early_valid = pipe_valid_reg[TILE_DIM-2];
  wire [        9:0] even_read_addr = early_word[10:1] + {9'd0, early_word[0]};
  wire [        9:0] odd_read_addr = early_word[10:1];
  wire               even_load = load_beat && !wt_addr[0];
  wire               odd_load = load_beat && wt_addr[0];

  reg                even_en_reg;
  reg                even_we_reg;
  reg  [        9:0] even_addr_reg;
  reg                odd_en_reg;
  reg                odd_we_reg;
  reg  [        9:0] odd_addr_reg;
  reg  [      255:0] load_data_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      even_en_reg <= 1'b0;
      even_we_reg <= 1'b0;
      odd_en_reg  <= 1'b0;
      odd_we_reg  <= 1'b0;
    end else begin
      even_en_reg <= even_load || early_valid;
      even_we_reg <= even_load;
      odd_en_reg  <= odd_load || early_valid;
      odd_we_reg  <= odd_load;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    even_addr_reg <= load_beat ? wt_addr[10:1] : even_read_addr;
    odd_addr_reg  <= load_beat ? wt_addr[10:1] : odd_read_addr;
  end

  always @(posedge clk) begin
    load_data_reg <= wt_data;
  end

  // BANKS
  wire [255:0] even_rdata;
  wire [255:0] odd_rdata;

  vd_ram_sp #(
      .WIDTH(256),
      .DEPTH(BANK_DEPTH)
  ) u_even (
      .clk  (clk),
      .en   (even_en_reg),
      .we   (even_we_reg),
      .addr (even_addr_reg),
      .wdata(load_data_reg),
      .rdata(even_rdata)
  );

  vd_ram_sp #(
      .WIDTH(256),
      .DEPTH(BANK_DEPTH)
  ) u_odd (
      .clk  (clk),
      .en   (odd_en_reg),
      .we   (odd_we_reg),
      .addr (odd_addr_reg),
      .wdata(load_data_reg),
      .rdata(odd_rdata)
  );

  // WINDOW
  reg               read_valid_reg;
  reg               read_swap_reg;
  reg [        4:0] read_offset_reg;
  reg [LIMIT_W-1:0] read_limit_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= issue_valid;
    end
  end

  always @(posedge clk) begin
    read_swap_reg   <= issue_word[0];
    read_offset_reg <= issue_addr[4:0];
    read_limit_reg  <= issue_limit;
  end

  wire [511:0] pair = read_swap_reg ? {even_rdata, odd_rdata} : {odd_rdata, even_rdata};
  wire [511:0] shifted = pair >> {read_offset_reg, 3'd0};

  reg [8*TILE_DIM-1:0] window_reg;
  integer column;
  always @(posedge clk) begin
    for (column = 0; column < TILE_DIM; column = column + 1) begin
      window_reg[8*column+:8] <= (read_valid_reg && (column < read_limit_reg)) ?
          shifted[8*column+:8] : 8'd0;
    end
  end

  // The banks take the word address from the stage before the issue
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^issue_word[10:1];
  /* verilator lint_on UNUSEDSIGNAL */

  assign window  = window_reg;
  assign reading = (pipe_valid_reg != {TILE_DIM{1'b0}}) || read_valid_reg;
  assign idle    = (state_reg == ST_FREE) && (pending_reg == 3'd0) && !reading;

endmodule

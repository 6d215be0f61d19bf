// Taps that mirror checker cover points for the cases that must reach them.
module vd_cover_tap #(
    parameter string NAME = ""
) (
    input logic clk,
    input logic rst_n,
    input logic hit
);
  import vd_tb_pkg::*;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && hit === 1'b1) vd_cover_hits::hit(NAME);
  end
endmodule

// A hit when `second` holds in the cycle after `first`
module vd_cover_tap_after #(
    parameter string NAME = ""
) (
    input logic clk,
    input logic rst_n,
    input logic first,
    input logic second
);
  import vd_tb_pkg::*;

  logic first_q;

  always @(posedge clk) begin
    first_q <= rst_n === 1'b1 && first === 1'b1;
    if (rst_n === 1'b1 && first_q && second === 1'b1) vd_cover_hits::hit(NAME);
  end
endmodule

// A state a case waits for before it acts
module vd_level_tap #(
    parameter string NAME = ""
) (
    input logic clk,
    input logic level
);
  import vd_tb_pkg::*;

  always @(posedge clk) vd_cover_hits::levels[NAME] = level === 1'b1;
endmodule

// Cycles in which a signal is high, for the cases that measure a rate
module vd_count_tap #(
    parameter string NAME = ""
) (
    input logic clk,
    input logic rst_n,
    input logic hit
);
  import vd_tb_pkg::*;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && hit === 1'b1) begin
      if (vd_cover_hits::tallies.exists(NAME)) vd_cover_hits::tallies[NAME]++;
      else vd_cover_hits::tallies[NAME] = 1;
    end
  end
endmodule

// ABORT WITH INTERACTION WORK
bind vd_top vd_cover_tap #(
    .NAME("vd_top_sva.c_abort_interaction")
) u_tap_abort_interaction (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (abort && !inter_idle)
);

bind vd_inter_rd vd_cover_tap #(
    .NAME("vd_inter_rd_sva.c_beat_dropped")
) u_tap_beat_dropped (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (dn_beat && drop_reg)
);

bind vd_writer vd_cover_tap #(
    .NAME("vd_writer_sva.c_abort_drops_beats")
) u_tap_abort_drops_beats (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (inter_drop)
);

bind vd_writer vd_level_tap #(
    .NAME("writer_uncommitted_beats")
) u_tap_uncommitted (
    .clk  (clk),
    .level(inter_pending_reg != 0)
);

bind vd_tile vd_cover_tap #(
    .NAME("vd_tile_sva.c_ring_full")
) u_tap_ring_full (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (u_ctrl.next_ready && u_ctrl.passes_left_reg && !u_ctrl.space_ok)
);

// KEPT TABLES AND REGISTER ORDERING
bind vd_cache vd_cover_tap #(
    .NAME("vd_cache_sva.c_race_keep_epoch")
) u_tap_race_keep_epoch (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (s2_valid_reg && s2_lookup && s2_epoch_reg != epoch_reg)
);

bind vd_regs vd_cover_tap #(
    .NAME("vd_regs_sva.c_read_and_write")
) u_tap_read_and_write (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (wr_fire && rd_sample_reg)
);

bind vd_regs vd_cover_tap_after #(
    .NAME("vd_regs_sva.c_read_after_write")
) u_tap_read_after_write (
    .clk   (clk),
    .rst_n (rst_n),
    .first (wr_fire),
    .second(rd_sample_reg)
);

// POOL PASSES
bind vd_top vd_count_tap #(
    .NAME("vd_pool.pass_taken")
) u_tap_pass_taken (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (u_pool.pass_taken)
);

// INTERACTION RESULT QUEUE
bind vd_inter_out vd_cover_tap #(
    .NAME("vd_inter_out_sva.c_data_fifo_full")
) u_tap_data_fifo_full (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (!data_in_ready)
);

bind vd_inter_out vd_cover_tap #(
    .NAME("vd_inter_out_sva.c_meta_fifo_full")
) u_tap_meta_fifo_full (
    .clk  (clk),
    .rst_n(rst_n),
    .hit  (!meta_in_ready)
);

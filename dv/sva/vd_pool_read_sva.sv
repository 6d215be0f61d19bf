// Checker for the pool's readout: retirement, output words and read spacing.
`include "vd_defines.vh"
module vd_pool_read_sva (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   abort,
    input logic                   rt_valid,
    input logic                   rt_ready,
    input logic [ `VD_SLOT_W-1:0] rt_slot,
    input logic [`VD_BEATS_W-1:0] rt_beats,
    input logic [  `VD_FMT_W-1:0] rt_fmt,
    input logic [`VD_ELEMS_W-1:0] rt_elems,
    input logic                   rt_free_valid,
    input logic                   ro_valid,
    input logic                   ro_ready,
    input logic [  `VD_ACC_W-1:0] ro_data,
    input logic [ `VD_BEAT_W-1:0] ro_beat,
    input logic                   ro_last,
    input logic [`VD_BEATS_W-1:0] ro_beats,
    input logic [`VD_CAUSE_W-1:0] ro_cause,
    input logic [ `VD_ADDR_W-1:0] ro_emb_addr,
    input logic [ `VD_ADDR_W-1:0] ro_stat_addr,
    input logic                   read_issue,
    input logic                   read_step,
    input logic                   read_last,
    input logic                   read_done,
    input logic                   read_req_reg,
    input logic                   read_active_reg,
    input logic                   read_flush_reg,
    input logic                   read_shifted,
    input logic                   fetch_valid_reg,
    input logic                   fetch_emit,
    input logic                   fetch_shift4,
    input logic                   fetch_shift8,
    input logic                   out_valid_reg,
    input logic                   skid_valid_reg
);

  default clocking cb @(posedge clk);
  endclocking

  // RETIREMENT
  a_rt_held :
  assert property (disable iff (!rst_n) rt_valid && !rt_ready && !abort |=> rt_valid);

  a_rt_stable :
  assert property (disable iff (!rst_n) rt_valid && !rt_ready && !abort |=> $stable(
      {rt_slot, rt_beats, rt_fmt, rt_elems}
  ));

  // OUTPUT WORDS
  a_ro_no_x :
  assert property (disable iff (!rst_n) !$isunknown({ro_valid, rt_ready, rt_free_valid}));

  a_ro_held :
  assert property (disable iff (!rst_n) ro_valid && !ro_ready && !abort |=> ro_valid);

  a_ro_stable :
  assert property (disable iff (!rst_n) ro_valid && !ro_ready && !abort |=> $stable(
      {ro_data, ro_beat, ro_last, ro_beats, ro_cause, ro_emb_addr, ro_stat_addr}
  ));

  a_ro_framing :
  assert property (disable iff (!rst_n)
      ro_valid |-> ({1'b0, ro_beat} < ro_beats) && (ro_last == ({1'b0, ro_beat} == ro_beats - 1)));

  // A bag's words leave in order from word 0, shifted bags included.
  logic [`VD_BEAT_W-1:0] next_beat;
  always_ff @(posedge clk) begin
    if (!rst_n || abort) next_beat <= '0;
    else if (ro_valid && ro_ready) next_beat <= ro_last ? '0 : ro_beat + 1'b1;
  end

  a_ro_order :
  assert property (disable iff (!rst_n) ro_valid |-> ro_beat == next_beat);

  // a fetched word always finds the output word or the spare word free
  a_ro_no_overwrite :
  assert property (disable iff (!rst_n)
      fetch_emit |-> !out_valid_reg || !skid_valid_reg || ro_ready);

  a_skid_behind_out :
  assert property (disable iff (!rst_n) skid_valid_reg |-> out_valid_reg);

  // READS
  // readout reads never take two cycles of the port running
  a_readout_spaced :
  assert property (disable iff (!rst_n) read_req_reg |-> !read_issue);

  a_readout_active :
  assert property (disable iff (!rst_n) read_step |-> read_active_reg);

  // the flush reads nothing and comes only after the last read of a shifted bag
  a_flush_shifted :
  assert property (disable iff (!rst_n) read_flush_reg |-> read_shifted && !read_issue);

  a_flush_after_last :
  assert property (disable iff (!rst_n)
      read_last && read_shifted && !abort |=> read_flush_reg && read_active_reg);

  a_done_frees :
  assert property (disable iff (!rst_n) read_done && !abort |=> !read_active_reg);

  a_free_single :
  assert property (disable iff (!rst_n) rt_free_valid |=> !rt_free_valid);

  // COVER POINTS
  c_readout_spare_word :
  cover property (@(posedge clk) disable iff (!rst_n) skid_valid_reg);

  c_readout_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) ro_valid && !ro_ready);

  c_flush_behind_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_step && read_flush_reg && read_req_reg);

  c_shift4_word :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_valid_reg && fetch_emit && fetch_shift4);

  c_shift8_word :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_valid_reg && fetch_emit && fetch_shift8);

endmodule

bind vd_pool_read vd_pool_read_sva u_sva (.*);

// Checker for the pooling unit's handshakes, return FIFO and accumulator hazards.
`include "vd_defines.vh"
module vd_pool_sva #(
    // kept for the bind, which passes every parameter of the pool
    /* verilator lint_off UNUSEDPARAM */
    parameter int NUM_SLOTS = 64,
    /* verilator lint_on UNUSEDPARAM */
    parameter int SLOT_AW   = 6,
    parameter int ACC_AW    = 9,
    parameter int ACC_COPIES = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         abort,
    input logic                         idle,
    input logic [        `VD_GEN_W-1:0] cur_gen,
    input logic                         pb_valid,
    input logic                         pb_ready,
    input logic [       `VD_SLOT_W-1:0] pb_slot,
    input logic [        `VD_GEN_W-1:0] pb_gen,
    input logic [       `VD_BEAT_W-1:0] pb_beat,
    input logic [    `VD_ROWDATA_W-1:0] pb_data,
    input logic [        `VD_WGT_W-1:0] pb_weight,
    input logic [      `VD_CAUSE_W-1:0] pb_cause,
    input logic                         pb_last,
    input logic                         pc_valid,
    input logic [        `VD_GEN_W-1:0] pc_gen,
    input logic                         rt_valid,
    input logic                         rt_ready,
    input logic [       `VD_SLOT_W-1:0] rt_slot,
    input logic [      `VD_BEATS_W-1:0] rt_beats,
    input logic                         rt_free_valid,
    input logic                         ro_valid,
    input logic                         ro_ready,
    input logic [               2047:0] ro_data,
    input logic [       `VD_BEAT_W-1:0] ro_beat,
    input logic                         ro_last,
    input logic [      `VD_BEATS_W-1:0] ro_beats,
    input logic [      `VD_CAUSE_W-1:0] ro_cause,
    input logic [       `VD_ADDR_W-1:0] ro_emb_addr,
    input logic [       `VD_ADDR_W-1:0] ro_stat_addr,
    input logic [                  4:0] ret_count,
    input logic                         ret_pop,
    input logic                         ret_out_valid,
    input logic                         read_issue,
    input logic                         read_req_reg,
    input logic                         rmw_read,
    input logic                         read_active_reg,
    input logic [                  5:0] read_slot_reg,
    input logic                         fetch_valid_reg,
    input logic                         out_valid_reg,
    input logic                         skid_valid_reg,
    input logic                         acc_wr_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // copy 0 stands for all, which the wrapper's checker compares
    input logic [       ACC_COPIES-1:0] acc_rd_en_reg,
    input logic [ACC_COPIES*ACC_AW-1:0] acc_rd_addr_reg,
    input logic [ACC_COPIES*ACC_AW-1:0] acc_wr_addr_reg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [           ACC_AW-1:0] sum_addr_reg,
    input logic                         mul_valid_reg,
    input logic                         mul_flag_reg,
    input logic [           ACC_AW-1:0] mul_addr_reg,
    input logic                         old_valid_reg,
    input logic                         old_flag_reg,
    input logic [           ACC_AW-1:0] old_addr_reg,
    input logic                         add_valid_reg,
    input logic                         add_flag_reg,
    input logic [           ACC_AW-1:0] add_addr_reg,
    input logic                         sum_valid_reg,
    input logic                         sum_flag_reg,
    input logic                         old_match_sum_reg,
    input logic [        `VD_ACC_W-1:0] add_old_reg,
    input logic [        `VD_LANES-1:0] add_old_carry_reg,
    input logic                         add_max_reg,
    input logic                         add_has_old_reg,
    input logic [        `VD_ACC_W-1:0] sum_data_reg,
    input logic [        `VD_LANES-1:0] sum_carry_reg,
    input logic                         head_valid_reg,
    input logic                         head_pop
);

  // rst_n at the last edge, low until the first reset. A disable condition reads rst_n after the
  // edge, so a reset of one edge needs this to cover the checks that span it, and a unit's reset
  // copy is unknown until the pin reaches it.
  logic reset_seen;
  logic rst_q;
  initial begin
    reset_seen = 1'b0;
    rst_q = 1'b0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    rst_q <= rst_n === 1'b1 && reset_seen;
  end

  default clocking cb @(posedge clk);
  endclocking

  // the beat bits of the word address are not part of the slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_slot(logic valid, logic flag, logic [ACC_AW-1:0] address,
                                     logic [`VD_SLOT_W-1:0] slot);
    return valid && !flag && (address[ACC_AW-1:3] == slot[SLOT_AW-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // FAN-OUT BEATS
  a_pb_ready_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(pb_ready));

  a_pb_held :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && !pb_ready && !abort |=> pb_valid);

  a_pb_stable :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && !pb_ready && !abort |=> $stable(
      {pb_slot, pb_gen, pb_beat, pb_data, pb_weight, pb_cause, pb_last}
  ));

  a_pb_ready_only_full :
  assert property (disable iff (!rst_n || !rst_q) !pb_ready |-> ret_count == 5'd16);

  a_flagged_is_last :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && pb_cause != 8'h00 |-> pb_last);

  // one beat per cycle whenever the readout leaves the read port alone
  a_full_rate :
  assert property (disable iff (!rst_n || !rst_q) ret_out_valid && !read_issue && !abort |-> ret_pop);

  // the registered head waits for the multiply stage and is never lost
  a_head_held :
  assert property (disable iff (!rst_n || !rst_q) head_valid_reg && !head_pop && !abort |=> head_valid_reg);

  a_head_fills :
  assert property (disable iff (!rst_n || !rst_q) ret_pop |=> head_valid_reg);

  a_ret_no_underflow :
  assert property (disable iff (!rst_n || !rst_q) ret_pop |-> ret_out_valid);

  // RETIREMENT AND READOUT
  a_rt_held :
  assert property (disable iff (!rst_n || !rst_q) rt_valid && !rt_ready && !abort |=> rt_valid);

  a_rt_stable :
  assert property (disable iff (!rst_n || !rst_q) rt_valid && !rt_ready && !abort |=> $stable(
      {rt_slot, rt_beats}
  ));

  a_ro_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(
      {ro_valid, rt_ready, pc_valid, rt_free_valid}
  ));

  a_ro_held :
  assert property (disable iff (!rst_n || !rst_q) ro_valid && !ro_ready && !abort |=> ro_valid);

  a_ro_stable :
  assert property (disable iff (!rst_n || !rst_q) ro_valid && !ro_ready && !abort |=> $stable(
      {ro_data, ro_beat, ro_last, ro_beats, ro_cause, ro_emb_addr, ro_stat_addr}
  ));

  a_ro_framing :
  assert property (disable iff (!rst_n || !rst_q)
      ro_valid |-> ({1'b0, ro_beat} < ro_beats) && (ro_last == ({1'b0, ro_beat} == ro_beats - 1)));

  // a fetched word always finds the output word or the spare word free
  a_ro_no_overwrite :
  assert property (disable iff (!rst_n || !rst_q)
      fetch_valid_reg |-> !out_valid_reg || !skid_valid_reg || ro_ready);
  a_skid_behind_out :
  assert property (disable iff (!rst_n || !rst_q) skid_valid_reg |-> out_valid_reg);
  // readout reads never take two cycles of the port running
  a_readout_spaced :
  assert property (disable iff (!rst_n || !rst_q) read_req_reg |-> !read_issue);

  a_free_single :
  assert property (disable iff (!rst_n || !rst_q) rt_free_valid |=> !rt_free_valid);

  // ACCUMULATOR HAZARDS
  // Every contribution of a retiring slot has landed, so no RMW of it is left.
  a_readout_after_writes :
  assert property (disable iff (!rst_n || !rst_q) read_issue |-> !same_slot(
      mul_valid_reg, mul_flag_reg, mul_addr_reg, read_slot_reg
  ) && !same_slot(
      old_valid_reg, old_flag_reg, old_addr_reg, read_slot_reg
  ) && !same_slot(
      add_valid_reg, add_flag_reg, add_addr_reg, read_slot_reg
  ) && !same_slot(
      sum_valid_reg, sum_flag_reg, sum_addr_reg, read_slot_reg
  ));

  a_readout_not_written :
  assert property (disable iff (!rst_n || !rst_q)
      read_req_reg && acc_wr_en |-> acc_wr_addr_reg[ACC_AW-1:0] != acc_rd_addr_reg[ACC_AW-1:0]);
  // REQUEST COPIES
  // The registered requests are the port's reads and writes, which the forwarding matches
  // take from the stage registers.
  a_rd_request :
  assert property (disable iff (!rst_n || !rst_q)
      acc_rd_en_reg[0] == (rmw_read || read_req_reg) && !(rmw_read && read_req_reg) &&
      (rmw_read -> acc_rd_addr_reg[ACC_AW-1:0] == mul_addr_reg));
  a_wr_request :
  assert property (disable iff (!rst_n || !rst_q)
      acc_wr_en == (sum_valid_reg && !sum_flag_reg) &&
      (acc_wr_en -> acc_wr_addr_reg[ACC_AW-1:0] == sum_addr_reg));

  // the matches taken a stage early agree with the addresses they stand for
  a_old_match_early :
  assert property (disable iff (!rst_n || !rst_q)
      old_valid_reg |-> old_match_sum_reg == (acc_wr_en && sum_addr_reg == old_addr_reg));

  // the add stage's old value already holds the word the sum stage writes to its address
  a_add_forward_early :
  assert property (disable iff (!rst_n || !rst_q)
      add_valid_reg && acc_wr_en && sum_addr_reg == add_addr_reg |->
      add_old_reg == sum_data_reg && add_old_carry_reg == sum_carry_reg);

  // a max compares whole lanes, so its old value never holds a pending carry
  a_max_old_resolved :
  assert property (disable iff (!rst_n || !rst_q)
      add_valid_reg && !add_flag_reg && add_max_reg && add_has_old_reg |-> add_old_carry_reg == '0);

  a_readout_active :
  assert property (disable iff (!rst_n || !rst_q) read_issue |-> read_active_reg);

  // CONTRIBUTIONS
  a_count_current_gen :
  assert property (disable iff (!rst_n || !rst_q) pc_valid && !abort |-> pc_gen == cur_gen);

  // ABORT
  a_abort_empties :
  assert property (disable iff (!rst_n || !rst_q) abort |=> idle);

  a_idle_quiet :
  assert property (disable iff (!rst_n || !rst_q) idle |-> !ro_valid && !pc_valid);

  // COVER POINTS
  c_forward_distance1 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) old_valid_reg && vd_pool.old_match_add);

  c_forward_distance2 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) old_valid_reg && old_match_sum_reg);

  c_forward_distance3 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) old_valid_reg && vd_pool.old_match_done_reg);

  c_forward_max :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                old_valid_reg && vd_pool.old_match_add && vd_pool.old_max_reg);

  c_return_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !pb_ready);

  c_readout_spare_word :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) skid_valid_reg);
  c_readout_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) ro_valid && !ro_ready);

endmodule

bind vd_pool vd_pool_sva #(
    .NUM_SLOTS(NUM_SLOTS),
    .SLOT_AW  (SLOT_AW),
    .ACC_AW   (ACC_AW),
    .ACC_COPIES(ACC_COPIES)
) u_sva (.*);

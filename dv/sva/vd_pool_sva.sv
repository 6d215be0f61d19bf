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
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        abort,
    input logic                                        idle,
    input logic [                       `VD_GEN_W-1:0] cur_gen,
    input logic                                        pb_valid,
    input logic                                        pb_ready,
    input logic [                      `VD_SLOT_W-1:0] pb_slot,
    input logic [                       `VD_GEN_W-1:0] pb_gen,
    input logic [                      `VD_BEAT_W-1:0] pb_beat,
    input logic [                   `VD_ROWDATA_W-1:0] pb_data,
    input logic [                       `VD_WGT_W-1:0] pb_weight,
    input logic [                     `VD_CAUSE_W-1:0] pb_cause,
    input logic                                        pb_last,
    input logic [                      `VD_MODE_W-1:0] pb_mode,
    input logic [                       `VD_FMT_W-1:0] pb_fmt,
    input logic [                      `VD_FRAC_W-1:0] pb_frac,
    input logic [                      `VD_QHDR_W-1:0] pb_qhdr,
    input logic                                        pc_valid,
    input logic [                       `VD_GEN_W-1:0] pc_gen,
    input logic [                     `VD_CLAMP_W-1:0] evt_dq_clamp,
    input logic                                        ro_valid,
    input logic [                                 4:0] ret_count,
    input logic                                        ret_pop,
    input logic                                        ret_out_valid,
    input logic [                   `VD_ROWDATA_W-1:0] ret_data,
    input logic [                       `VD_FMT_W-1:0] ret_fmt,
    /* verilator lint_off UNUSEDSIGNAL */
    // the pass bit alone
    input logic [                      `VD_BEAT_W-1:0] ret_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [                       `VD_WGT_W-1:0] ret_weight,
    input logic [                      `VD_MODE_W-1:0] ret_mode,
    input logic                                        second_pass_reg,
    input logic                                        read_issue,
    input logic [                         SLOT_AW-1:0] read_slot,
    input logic                                        rmw_read,
    input logic                                        acc_wr_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // copy 0 stands for all, which the wrapper's checker compares
    input logic [                      ACC_COPIES-1:0] acc_rd_en_reg,
    input logic [               ACC_COPIES*ACC_AW-1:0] acc_rd_addr_reg,
    input logic [               ACC_COPIES*ACC_AW-1:0] acc_wr_addr_reg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [                          ACC_AW-1:0] sum_addr_reg,
    input logic                                        mul_valid_reg,
    input logic                                        mul_flag_reg,
    input logic [                          ACC_AW-1:0] mul_addr_reg,
    input logic                                        old_valid_reg,
    input logic                                        old_flag_reg,
    input logic [                          ACC_AW-1:0] old_addr_reg,
    input logic                                        add_valid_reg,
    input logic                                        add_flag_reg,
    input logic [                          ACC_AW-1:0] add_addr_reg,
    input logic                                        sum_valid_reg,
    input logic                                        sum_flag_reg,
    input logic                                        old_match_sum_reg,
    input logic [                       `VD_ACC_W-1:0] add_old_reg,
    input logic [                       `VD_LANES-1:0] add_old_carry_reg,
    input logic                                        add_max_reg,
    input logic                                        add_has_old_reg,
    input logic [                       `VD_ACC_W-1:0] sum_data_reg,
    input logic [                       `VD_LANES-1:0] sum_carry_reg,
    input logic                                        head_valid_reg,
    input logic                                        head_pop,
    input logic [                       `VD_FMT_W-1:0] head_fmt_reg,
    input logic [                      `VD_SLOT_W-1:0] head_slot_reg,
    input logic [                       `VD_GEN_W-1:0] head_gen_reg,
    input logic [                      `VD_BEAT_W-1:0] head_word_reg,
    input logic [                       `VD_WGT_W-1:0] head_weight_reg,
    input logic [                      `VD_MODE_W-1:0] head_mode_reg,
    input logic [            `VD_LANES*`VD_TERM_W-1:0] head_term_reg,
    input logic [            `VD_LANES*`VD_TERM_W-1:0] head_contrib,
    input logic [`VD_LANES*(`VD_TERM_W+`VD_WGT_W)-1:0] head_weighted,
    input logic                                        deq_advance,
    input logic                                        deq_valid,
    input logic [                       `VD_FMT_W-1:0] deq_fmt,
    input logic [                      `VD_SLOT_W-1:0] deq_slot,
    input logic [                       `VD_GEN_W-1:0] deq_gen,
    input logic [                      `VD_BEAT_W-1:0] deq_word,
    input logic [                       `VD_WGT_W-1:0] deq_weight,
    input logic [                      `VD_MODE_W-1:0] deq_mode,
    input logic                                        done_valid_reg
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
                                     logic [SLOT_AW-1:0] slot);
    return valid && !flag && (address[ACC_AW-1:3] == slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int LANES = `VD_LANES;
  localparam int TERM_W = `VD_TERM_W;
  localparam int WEIGHTED_W = `VD_TERM_W + `VD_WGT_W;
  localparam logic [`VD_MODE_W-1:0] MODE_WSUM = `VD_MODE_WSUM;

  // FAN-OUT BEATS
  a_pb_ready_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(pb_ready));

  a_pb_held :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && !pb_ready && !abort |=> pb_valid);

  a_pb_stable :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && !pb_ready && !abort |=> $stable(
      {
        pb_slot,
        pb_gen,
        pb_beat,
        pb_data,
        pb_weight,
        pb_mode,
        pb_cause,
        pb_last,
        pb_fmt,
        pb_frac,
        pb_qhdr
      }
  ));

  // the FIFO is full, or an INT4 record's first pass is offered
  a_pb_ready_only_full :
  assert property (disable iff (!rst_n || !rst_q)
      !pb_ready |-> ret_count == 5'd16 || (pb_fmt[`VD_FMT_NIBBLE] && !second_pass_reg));

  a_flagged_is_last :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && pb_cause != '0 |-> pb_last);

  // INT4 PASSES
  a_first_pass_holds :
  assert property (disable iff (!rst_n || !rst_q)
      pb_valid && pb_fmt[`VD_FMT_NIBBLE] && !second_pass_reg |-> !pb_ready);

  a_second_pass_offered :
  assert property (disable iff (!rst_n || !rst_q)
      second_pass_reg && !abort |-> pb_valid && pb_fmt[`VD_FMT_NIBBLE]);

  // the second pass is the next to leave the head, one word on, of the same record
  a_second_pass_next :
  assert property (disable iff (!rst_n || !rst_q)
      head_pop && head_fmt_reg[`VD_FMT_NIBBLE] && !head_word_reg[0] |->
      deq_valid && deq_fmt == head_fmt_reg && deq_slot == head_slot_reg &&
      deq_gen == head_gen_reg && deq_word == (head_word_reg | 3'd1) &&
      deq_weight == head_weight_reg && deq_mode == head_mode_reg);

  a_second_pass_odd :
  assert property (disable iff (!rst_n || !rst_q)
      deq_valid && deq_fmt[`VD_FMT_NIBBLE] && deq_word[0] && deq_advance && !abort |->
      head_valid_reg && head_fmt_reg[`VD_FMT_NIBBLE] && !head_word_reg[0]);

  // one pass a cycle whenever the readout leaves the read port alone
  a_full_rate :
  assert property (disable iff (!rst_n || !rst_q) ret_out_valid && !read_issue && !abort |-> ret_pop);

  // the head waits for the contribution stage and is never lost
  a_head_held :
  assert property (disable iff (!rst_n || !rst_q) head_valid_reg && !head_pop && !abort |=> head_valid_reg);

  a_head_fills :
  assert property (disable iff (!rst_n || !rst_q) deq_advance && deq_valid && !abort |=> head_valid_reg);

  a_ret_no_underflow :
  assert property (disable iff (!rst_n || !rst_q) ret_pop |-> ret_out_valid);

  // TERMS
  function automatic logic terms_in_range(logic [LANES*WEIGHTED_W-1:0] values);
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [WEIGHTED_W-1:0] value;
      value = values[lane*WEIGHTED_W+:WEIGHTED_W];
      if (value > (1 <<< (TERM_W - 1)) - 1 || value < -(1 <<< (TERM_W - 1))) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_weighted_range :
  assert property (disable iff (!rst_n || !rst_q)
      head_valid_reg && head_mode_reg == MODE_WSUM |-> terms_in_range(
      head_weighted
  ));

  // The weighted term is the clamped product of the term and the weight.
  function automatic logic [LANES*TERM_W-1:0] weigh(logic [LANES*TERM_W-1:0] terms,
                                                    logic [`VD_WGT_W-1:0] weight);
    logic [LANES*TERM_W-1:0] result;
    for (int lane = 0; lane < LANES; lane++) begin
      longint product;
      product = longint'($signed(terms[lane*TERM_W+:TERM_W])) * longint'($signed(weight));
      if (product > (1 <<< (TERM_W - 1)) - 1) product = (1 <<< (TERM_W - 1)) - 1;
      if (product < -(1 <<< (TERM_W - 1))) product = -(1 <<< (TERM_W - 1));
      result[lane*TERM_W+:TERM_W] = TERM_W'(product);
    end
    return result;
  endfunction

  function automatic logic [LANES*WEIGHTED_W-1:0] weigh_wide(logic [LANES*TERM_W-1:0] terms,
                                                             logic [`VD_WGT_W-1:0] weight);
    logic [LANES*WEIGHTED_W-1:0] result;
    for (int lane = 0; lane < LANES; lane++) begin
      result[lane*WEIGHTED_W+:WEIGHTED_W] =
          WEIGHTED_W'(longint'($signed(terms[lane*TERM_W+:TERM_W])) * longint'($signed(weight)));
    end
    return result;
  endfunction

  a_weighted_terms :
  assert property (disable iff (!rst_n || !rst_q)
      head_valid_reg && head_mode_reg == MODE_WSUM |->
      head_contrib == weigh(
      head_term_reg, head_weight_reg
  ));

  // Release 1.0 contribution of a pass of a format without a header: the element, times the
  // weight for weighted sum.
  function automatic logic [LANES*TERM_W-1:0] release_terms(
      logic [`VD_ROWDATA_W-1:0] data, logic nibble, logic second, logic [`VD_WGT_W-1:0] weight,
      logic weighted);
    logic [LANES*TERM_W-1:0] result;
    for (int lane = 0; lane < LANES; lane++) begin
      int element;
      int base;
      base = second ? 256 : 0;
      if (nibble) element = int'($signed(data[base+lane*4+:4]));
      else element = int'($signed(data[lane*8+:8]));
      if (weighted) element = element * int'($signed(weight));
      result[lane*TERM_W+:TERM_W] = TERM_W'(element);
    end
    return result;
  endfunction

  // The expected terms travel beside the five stages and the head, which advance together.
  localparam int RELEASE_STAGES = 6;
  logic [LANES*TERM_W-1:0] release_stage  [RELEASE_STAGES];
  logic                    release_rowwise[RELEASE_STAGES];

  always_ff @(posedge clk) begin
    if (deq_advance) begin
      release_stage[0] <= release_terms(
          ret_data, ret_fmt[`VD_FMT_NIBBLE], ret_word[0], ret_weight, ret_mode == MODE_WSUM
      );
      release_rowwise[0] <= ret_fmt[`VD_FMT_ROWWISE];
      for (int stage = 1; stage < RELEASE_STAGES; stage++) begin
        release_stage[stage]   <= release_stage[stage-1];
        release_rowwise[stage] <= release_rowwise[stage-1];
      end
    end
  end

  a_release_terms :
  assert property (disable iff (!rst_n || !rst_q)
      head_valid_reg && !head_fmt_reg[`VD_FMT_ROWWISE] |->
      !release_rowwise[RELEASE_STAGES-1] && head_contrib == release_stage[RELEASE_STAGES-1]);

  a_clamp_count_range :
  assert property (disable iff (!rst_n || !rst_q) evt_dq_clamp <= 7'd64);

  a_clamp_count_landed :
  assert property (disable iff (!rst_n || !rst_q) evt_dq_clamp != 0 |-> done_valid_reg);

  // ACCUMULATOR HAZARDS
  // Every contribution of a retiring slot has landed, so no RMW of it is left.
  a_readout_after_writes :
  assert property (disable iff (!rst_n || !rst_q) read_issue |-> !same_slot(
      mul_valid_reg, mul_flag_reg, mul_addr_reg, read_slot
  ) && !same_slot(
      old_valid_reg, old_flag_reg, old_addr_reg, read_slot
  ) && !same_slot(
      add_valid_reg, add_flag_reg, add_addr_reg, read_slot
  ) && !same_slot(
      sum_valid_reg, sum_flag_reg, sum_addr_reg, read_slot
  ));

  // readout read on the port this cycle
  logic read_port;
  always_ff @(posedge clk) read_port <= rst_n && !abort && read_issue;

  a_readout_not_written :
  assert property (disable iff (!rst_n || !rst_q)
      read_port && acc_wr_en |-> acc_wr_addr_reg[ACC_AW-1:0] != acc_rd_addr_reg[ACC_AW-1:0]);
  // REQUEST COPIES
  // The registered requests are the port's reads and writes, which the forwarding matches
  // take from the stage registers.
  a_rd_request :
  assert property (disable iff (!rst_n || !rst_q)
      acc_rd_en_reg[0] == (rmw_read || read_port) && !(rmw_read && read_port) &&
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
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !pb_ready && ret_count == 5'd16);

  c_second_pass_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) second_pass_reg && !pb_ready);

  c_weighted_clamp :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                head_valid_reg && head_mode_reg == MODE_WSUM &&
                head_weighted != weigh_wide(
      head_term_reg, head_weight_reg
  ));

  c_clamp_count :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) evt_dq_clamp != 0);

endmodule

bind vd_pool vd_pool_sva #(
    .NUM_SLOTS(NUM_SLOTS),
    .SLOT_AW  (SLOT_AW),
    .ACC_AW   (ACC_AW),
    .ACC_COPIES(ACC_COPIES)
) u_sva (.*);

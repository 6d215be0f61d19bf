// Checker for the dense vector and projection weight reads.
module vd_inter_rd_sva #(
    parameter int DENSE_ENTRIES = 4,
    parameter int CREDIT_W      = $clog2(DENSE_ENTRIES + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                abort,
    input logic [         1:0] rd_req_valid,
    input logic [         1:0] rd_req_ready,
    input logic [       127:0] rd_req_addr,
    input logic [        15:0] rd_req_len,
    input logic [         1:0] rd_resp_valid,
    input logic [CREDIT_W-1:0] credit_reg,
    input logic                dn_start,
    input logic                dn_release,
    input logic                sample_taken,
    input logic                dn_valid,
    input logic                dn_last,
    input logic                sb_valid,
    input logic                sb_in_ready,
    input logic [         2:0] wt_state_reg,
    input logic [        11:0] dn_out_reg,
    input logic [        11:0] wt_out_reg,
    input logic                wl_valid,
    input logic                wl_ready,
    input logic                wt_done,
    input logic                wt_valid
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

  localparam [2:0] WT_IDLE = 3'd0;

  default clocking cb @(posedge clk);
  endclocking

  // REQUESTS
  a_req_held :
  assert property (disable iff (!rst_n || !rst_q)
      rd_req_valid[0] && !rd_req_ready[0] |=> abort || (rd_req_valid[0] && $stable(
      {rd_req_addr[63:0], rd_req_len[7:0]}
  )));

  a_req_held_weights :
  assert property (disable iff (!rst_n || !rst_q)
      rd_req_valid[1] && !rd_req_ready[1] |=> abort || (rd_req_valid[1] && $stable(
      {rd_req_addr[127:64], rd_req_len[15:8]}
  )));

  a_no_read_in_abort :
  assert property (disable iff (!rst_n || !rst_q) abort |-> rd_req_valid == 2'b00);

  // a burst stays inside its 4 KB page and within 32 beats
  a_req_page :
  assert property (disable iff (!rst_n || !rst_q)
      rd_req_valid[0] |-> rd_req_len[7:0] <= 8'd15 && rd_req_addr[4:0] == 5'd0 &&
      {1'b0, rd_req_addr[11:0]} + {rd_req_len[7:0], 5'd0} + 13'd32 <= 13'd4096);

  a_req_page_weights :
  assert property (disable iff (!rst_n || !rst_q)
      rd_req_valid[1] |-> rd_req_len[15:8] <= 8'd31 && rd_req_addr[68:64] == 5'd0 &&
      {1'b0, rd_req_addr[75:64]} + {rd_req_len[15:8], 5'd0} + 13'd32 <= 13'd4096);

  // DENSE ENTRIES
  localparam bit [CREDIT_W-1:0] ENTRIES = DENSE_ENTRIES[CREDIT_W-1:0];

  // A dense read goes out only into an entry reserved for it, and the tile never
  // returns more entries than it has.
  a_credit_bound :
  assert property (disable iff (!rst_n || !rst_q) credit_reg <= ENTRIES);

  a_start_with_credit :
  assert property (disable iff (!rst_n || !rst_q) dn_start |-> credit_reg != 0);

  a_release_owed :
  assert property (disable iff (!rst_n || !rst_q) dn_release |-> credit_reg != ENTRIES || dn_start);

  // The dense read of sample s starts only once the tile has taken every embedding of sample
  // s-3, counted over all samples since the last reset or abort.
  int unsigned samples_started;
  int unsigned samples_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      samples_started <= 0;
      samples_taken   <= 0;
    end else begin
      samples_started <= samples_started + (dn_start ? 1 : 0);
      samples_taken   <= samples_taken + (sample_taken ? 1 : 0);
    end
  end

  a_start_after_embeddings :
  assert property (disable iff (!rst_n || !rst_q) dn_start && !abort |-> samples_started < samples_taken + 3);

  // The tile takes a sample only into a free bank and frees a bank only with its sample's
  // dense vector, so the lead never passes 3 + DENSE_ENTRIES.
  a_taken_bound :
  assert property (disable iff (!rst_n || !rst_q) samples_taken <= samples_started + DENSE_ENTRIES);

  a_sample_queue :
  assert property (disable iff (!rst_n || !rst_q) dn_start |-> sb_in_ready);

  a_dense_expected :
  assert property (disable iff (!rst_n || !rst_q) dn_valid |-> sb_valid);

  // WEIGHTS
  // Weight reads follow the tile's load request and push into the reserved scratchpad.
  a_weights_after_request :
  assert property (disable iff (!rst_n || !rst_q) rd_req_valid[1] |-> wt_state_reg != WT_IDLE);

  a_wl_only_idle :
  assert property (disable iff (!rst_n || !rst_q) wl_valid && wl_ready |-> wt_state_reg == WT_IDLE);

  a_done_after_beats :
  assert property (disable iff (!rst_n || !rst_q) wt_done |-> !wt_valid);

  // RESPONSES
  a_dense_response_expected :
  assert property (disable iff (!rst_n || !rst_q) rd_resp_valid[0] |-> dn_out_reg != 12'd0);

  a_weight_response_expected :
  assert property (disable iff (!rst_n || !rst_q) rd_resp_valid[1] |-> wt_out_reg != 12'd0);

  a_dense_last :
  assert property (disable iff (!rst_n || !rst_q) dn_valid && dn_last |-> sb_valid);

  // COVER POINTS
  c_dense_credit_spent :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_inter_rd.dn_state_reg == vd_inter_rd.DN_WAIT && vd_inter_rd.credit_reg == 0);

  c_sample_beats_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_inter_rd.sb_in_ready);

  c_beat_dropped :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_inter_rd.dn_beat && vd_inter_rd.drop_reg);

  c_weight_error :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_inter_rd.wt_done_reg && vd_inter_rd.wt_done_err_reg);

endmodule

bind vd_inter_rd vd_inter_rd_sva #(.DENSE_ENTRIES(DENSE_ENTRIES)) u_sva (.*);

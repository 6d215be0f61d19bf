// Checker for the result writer's AXI channels, queues and buffer pointers.
module vd_writer_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         port_rst_n,
    input logic         abort,
    input logic         idle,
    input logic         wq_valid,
    input logic         wq_ready,
    input logic [255:0] wq_data,
    input logic         wq_first,
    input logic         wq_last,
    input logic [  3:0] wq_beats,
    input logic [ 63:0] wq_emb_addr,
    input logic [ 63:0] wq_stat_addr,
    input logic [ 31:0] wq_status,
    input logic         rec_valid,
    input logic         rec_ready,
    input logic [ 63:0] rec_addr,
    input logic         bag_done_valid,
    input logic         job_drained_valid,
    input logic         rec_done_valid,
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  4:0] bag_beats_reg,
    input logic [  5:0] emb_wr_ptr_reg,
    input logic [  5:0] emb_aw_ptr_reg,
    input logic [  5:0] emb_rd_ptr_reg,
    input logic         cmd_push,
    input logic         cmd_in_ready,
    input logic         cmd_pop,
    input logic         cmd_out_valid,
    input logic         commit_cmd,
    input logic         commit_emb,
    input logic [  4:0] part_beats,
    input logic         worder_push,
    input logic         worder_in_ready,
    input logic         pf_fill_reg,
    input logic         pf_in_ready,
    input logic         b_emb,
    input logic         b_status,
    input logic         b_record,
    input logic         emb_bid_valid,
    input logic         status_bid_valid,
    input logic         rec_bid_valid,
    input logic [  4:0] bag_count,
    input logic [  4:0] released_reg,
    input logic         iw_valid,
    input logic         iw_ready,
    input logic [255:0] iw_data,
    input logic [ 63:0] iw_addr,
    input logic         iw_last,
    input logic         iw_bank,
    input logic         iw_job_last,
    input logic         b_inter,
    input logic         inter_bid_valid,
    input logic         icmd_push,
    input logic [  2:0] icmd_count,
    input logic         commit_inter,
    input logic [  4:0] ihead_beats,
    input logic [  4:0] inter_count,
    input logic [  4:0] inter_pending_reg,
    input logic [  4:0] inter_drop_reg,
    input logic [  4:0] iw_beats_reg,
    input logic [  1:0] inter_wait_reg,
    input logic         job_drained,
    input logic         job_head_bank
);

  // rst_n and port_rst_n at the last edge, low until the first reset. A disable condition reads
  // rst_n after the edge, so a reset of one edge needs this to cover the checks that span it, and a
  // unit's reset copy is unknown until the pin reaches it. The port flops leave reset with the
  // copy but enter it two edges ahead of it.
  logic reset_seen;
  logic rst_q;
  initial begin
    reset_seen = 1'b0;
    rst_q = 1'b0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    rst_q <= rst_n === 1'b1 && port_rst_n === 1'b1 && reset_seen;
  end

  default clocking cb @(posedge clk);
  endclocking

  // AW CHANNEL
  a_aw_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready}
  ));

  a_aw_held :
  assert property (disable iff (!rst_n || !rst_q) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid);

  a_aw_stable :
  assert property (disable iff (!rst_n || !rst_q) m_axi_awvalid && !m_axi_awready |=> $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  a_aw_fixed :
  assert property (disable iff (!rst_n || !rst_q)
      m_axi_awvalid |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && m_axi_awlen <= 8'd15);

  a_aw_page :
  assert property (disable iff (!rst_n || !rst_q)
      m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen, 5'd0} + 13'd32 <= 13'd4096);

  a_aw_id :
  assert property (disable iff (!rst_n || !rst_q) m_axi_awvalid |-> m_axi_awid <= 4'd3);

  // W CHANNEL
  a_w_held :
  assert property (disable iff (!rst_n || !rst_q) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid);

  a_w_stable :
  assert property (disable iff (!rst_n || !rst_q) m_axi_wvalid && !m_axi_wready |=> $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // B CHANNEL
  a_bready_after_reset :
  assert property (disable iff (!rst_n || !rst_q) $past(rst_n) |-> m_axi_bready);

  a_b_known_id :
  assert property (disable iff (!rst_n || !rst_q) m_axi_bvalid |-> m_axi_bid <= 4'd3);

  a_b_emb_outstanding :
  assert property (disable iff (!rst_n || !rst_q) b_emb |-> emb_bid_valid);

  a_b_status_outstanding :
  assert property (disable iff (!rst_n || !rst_q) b_status |-> status_bid_valid);

  a_b_record_outstanding :
  assert property (disable iff (!rst_n || !rst_q) b_record |-> rec_bid_valid);

  a_b_inter_outstanding :
  assert property (disable iff (!rst_n || !rst_q) b_inter |-> inter_bid_valid);

  // INPUTS
  // The requantizer withdraws its beat in the cycle of an abort, as the other sources do.
  a_wq_held :
  assert property (disable iff (!rst_n || !rst_q) wq_valid && !wq_ready && !abort |=> abort || wq_valid);

  a_wq_stable :
  assert property (disable iff (!rst_n || !rst_q) wq_valid && !wq_ready && !abort |=> abort || $stable(
      {wq_data, wq_first, wq_last, wq_emb_addr, wq_stat_addr, wq_status}
  ));

  a_wq_bag_length :
  assert property (disable iff (!rst_n || !rst_q)
      wq_valid && wq_ready && wq_last |-> bag_beats_reg + 5'd1 == {wq_beats, 1'b0});

  a_wq_first_matches :
  assert property (disable iff (!rst_n || !rst_q)
      wq_valid && wq_ready |-> wq_first == (bag_beats_reg == 5'd0));

  a_iw_held :
  assert property (disable iff (!rst_n || !rst_q) iw_valid && !iw_ready && !abort |=> iw_valid && $stable(
      {iw_data, iw_addr, iw_last, iw_bank, iw_job_last}
  ));

  // an interaction burst is at most 16 beats and stays inside its 4 KB page
  a_iw_burst :
  assert property (disable iff (!rst_n || !rst_q)
      iw_valid && iw_ready |-> iw_beats_reg <= 5'd15 && iw_addr[4:0] == 5'd0 &&
      {1'b0, iw_addr[11:0]} + {3'd0, iw_beats_reg, 5'd0} + 13'd32 <= 13'd4096);

  a_rec_held :
  assert property (disable iff (!rst_n || !rst_q) rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_addr
  ));

  a_reports_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(
      {wq_ready, rec_ready, bag_done_valid, job_drained_valid, rec_done_valid}
  ));

  // QUEUES AND BUFFER
  a_cmd_no_overflow :
  assert property (disable iff (!rst_n || !rst_q) cmd_push |-> cmd_in_ready);

  a_cmd_no_underflow :
  assert property (disable iff (!rst_n || !rst_q) cmd_pop |-> cmd_out_valid);

  a_worder_no_overflow :
  assert property (disable iff (!rst_n || !rst_q) worder_push |-> worder_in_ready);

  a_prefetch_no_overflow :
  assert property (disable iff (!rst_n || !rst_q) pf_fill_reg |-> pf_in_ready);

  // Pointers keep their order: read, then committed end, then written end.
  a_pointer_order :
  assert property (disable iff (!rst_n || !rst_q)
      (emb_aw_ptr_reg - emb_rd_ptr_reg) <= (emb_wr_ptr_reg - emb_rd_ptr_reg) &&
      (emb_wr_ptr_reg - emb_rd_ptr_reg) <= 6'd32);

  a_burst_buffered :
  assert property (disable iff (!rst_n || !rst_q)
      commit_emb |-> (emb_wr_ptr_reg - emb_aw_ptr_reg) >= {1'b0, part_beats});

  // interaction beats: buffered, not yet committed, and left to drop after an abort
  a_inter_counts :
  assert property (disable iff (!rst_n || !rst_q)
      inter_pending_reg + inter_drop_reg <= inter_count && inter_count <= 5'd16);

  a_inter_burst_buffered :
  assert property (disable iff (!rst_n || !rst_q) commit_inter |-> inter_pending_reg >= ihead_beats);

  a_icmd_no_overflow :
  assert property (disable iff (!rst_n || !rst_q) icmd_push |-> icmd_count < 3'd4);

  a_inter_no_commit_on_abort :
  assert property (disable iff (!rst_n || !rst_q) abort |-> !commit_inter);

  a_drained_after_inter :
  assert property (disable iff (!rst_n || !rst_q) job_drained |-> !inter_wait_reg[job_head_bank]);

  a_released_bound :
  assert property (disable iff (!rst_n || !rst_q) released_reg <= bag_count && bag_count <= 5'd16);

  // ABORT
  a_abort_no_commit :
  assert property (disable iff (!rst_n || !rst_q) abort |-> !commit_cmd);

  a_idle_quiet :
  assert property (disable iff (!rst_n || !rst_q) idle |-> !m_axi_awvalid && !m_axi_wvalid);

  // COVER POINTS
  c_burst_waits_data :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_writer.bag_beats_reg != 0 && !wq_valid);

  c_inter_burst_waits_data :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_writer.iw_beats_reg != 0 && !vd_writer.iw_valid);

  c_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_writer.commit_emb && vd_writer.crosses && !vd_writer.split_reg);

  c_split_second :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_writer.commit_emb && vd_writer.split_reg);

  c_aw_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_writer.m_axi_awvalid && !vd_writer.m_axi_awready);

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_writer.m_axi_wvalid && vd_writer.m_axi_wready && vd_writer.m_axi_awvalid &&
                !vd_writer.m_axi_awready);

  c_record_first :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_writer.commit_rec && vd_writer.cmd_out_valid);

  c_command_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_writer.cmd_in_ready);

  c_inter_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_writer.inter_in_ready);

  c_inter_command_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_writer.icmd_in_ready);

  c_order_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_writer.worder_in_ready);

  c_prefetch_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_writer.u_pf_fifo.in_ready);

  c_emb_bid_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_writer.u_emb_bid_fifo.in_ready);

  c_status_bid_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_writer.u_status_bid_fifo.in_ready);

  c_inter_bid_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_writer.u_inter_bid_fifo.in_ready);

  c_record_bid_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_writer.u_rec_bid_fifo.in_ready);

  c_job_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_writer.u_job_fifo.in_ready);

  c_abort_drops_beats :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_writer.inter_drop);

endmodule

bind vd_writer vd_writer_sva u_sva (.*);

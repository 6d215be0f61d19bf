// Command processor: job ring, two job banks, status records and abort.
`include "vd_defines.vh"

module vd_cmd #(
    parameter ROW_PORTS = 2
) (
    input wire clk,
    input wire rst_n,

    // register file
    input  wire                      cfg_enable,
    input  wire [    `VD_ADDR_W-1:0] cfg_ring_base,
    input  wire [               3:0] cfg_ring_log2,
    input  wire [`VD_RING_IDX_W-1:0] cfg_doorbell,
    input  wire                      cfg_abort_req,
    output wire                      cmd_busy,
    output wire                      cmd_aborting,
    output wire                      cmd_sweep,
    output wire                      cmd_idle,
    output wire [`VD_RING_IDX_W-1:0] cmd_consumer,
    output wire                      cmd_clr_enable,
    output wire                      evt_job_valid,
    output wire [ `VD_JOB_RES_W-1:0] evt_job_result,
    output wire                      evt_abort_done,
    output wire                      evt_record_err,

    // reset sweep and abort
    input  wire init_done,
    input  wire units_idle,
    // The port name is shared with every unit, so the C++ keyword clash is waived.
    /* verilator lint_off SYMRSVDWORD */
    output wire abort,
    /* verilator lint_on SYMRSVDWORD */

    // read port 0 of the 256-bit arbiter
    output wire                     rd_req_valid,
    input  wire                     rd_req_ready,
    output wire [   `VD_ADDR_W-1:0] rd_req_addr,
    output wire [              7:0] rd_req_len,
    input  wire                     rd_resp_valid,
    input  wire [`VD_BUSDATA_W-1:0] rd_resp_data,
    input  wire                     rd_resp_err,
    input  wire                     rd_resp_last,

    // table and feature broadcast
    output wire                  tbl_wr_valid,
    output wire                  tbl_wr_bank,
    output wire [ `VD_TBL_W-1:0] tbl_wr_index,
    output wire [  `VD_TD_W-1:0] tbl_wr_data,
    output wire [`VD_ROW1_W-1:0] tbl_wr_row1,
    output wire                  fm_wr_valid,
    output wire                  fm_wr_bank,
    output wire [`VD_FEAT_W-1:0] fm_wr_index,
    output wire [  `VD_FM_W-1:0] fm_wr_data,

    // job start
    output wire                 job_valid,
    input  wire                 job_ready,
    output wire                 job_bank,
    output wire [`VD_JOB_W-1:0] job_data,

    // interaction path
    output wire                ij_valid,
    input  wire                ij_ready,
    output wire                ij_bank,
    output wire [`VD_IJ_W-1:0] ij_data,
    input  wire                pe_valid,  // a projection weight read of the job failed
    input  wire                pe_bank,
    // table set complete, to the cache (push)
    output wire                cj_valid,
    output wire                cj_bank,
    output wire                cj_keep,

    // writer
    input  wire                     bag_done_valid,
    input  wire                     bag_done_bank,
    input  wire [             31:0] bag_done_status,
    input  wire                     job_drained_valid,
    input  wire                     job_drained_bank,
    input  wire                     job_drained_err,
    output wire                     rec_valid,
    input  wire                     rec_ready,
    output wire                     rec_bank,
    output wire [   `VD_ADDR_W-1:0] rec_addr,
    output wire [`VD_BUSDATA_W-1:0] rec_data,
    input  wire                     rec_done_valid,
    input  wire                     rec_done_bank,
    input  wire                     rec_done_err
);

  localparam NUM_BANKS = 2;
  localparam COUNT_W = 32;
  localparam SAT_W = 16;
  localparam REC_ALIGN = 5;  // status records are 32-byte aligned

  // SEQUENCER STATES
  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_REQ = 2'd1;
  localparam [1:0] SEQ_WAIT = 2'd2;

  wire [`VD_ADDR_W-1:0] desc_record_addr;

  // Reserved status bits are not counted, and records are placed on 32-byte boundaries.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = &{1'b0, bag_done_status[15:`VD_CAUSE_W], desc_record_addr[REC_ALIGN-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ABORT CONTROL
  reg aborting_reg;
  reg abort_reg;
  reg flush_reg;
  reg clr_enable_reg;
  reg abort_done_reg;
  wire abort_start = cfg_abort_req && !aborting_reg;
  wire stop = aborting_reg || cfg_abort_req;

  // BANK STATE
  reg [NUM_BANKS-1:0] busy_reg;  // job in flight
  reg [NUM_BANKS-1:0] final_reg;  // outcome known, record may go
  reg [NUM_BANKS-1:0] running_reg;  // handed to the fetcher
  reg [NUM_BANKS-1:0] no_record_reg;  // descriptor read failed
  reg [NUM_BANKS-1:0] fetch_fail_reg;  // tables or feature map read failed
  reg [NUM_BANKS-1:0] write_err_reg;
  reg [NUM_BANKS-1:0] proj_err_reg;
  reg [`VD_RING_IDX_W-1:0] ring_index_reg[0:NUM_BANKS-1];
  reg [31:0] tag_reg[0:NUM_BANKS-1];
  reg [`VD_ADDR_W-1:REC_ALIGN] record_addr_reg[0:NUM_BANKS-1];
  reg [COUNT_W-1:0] elapsed_reg[0:NUM_BANKS-1];  // cycles since the descriptor request
  reg [COUNT_W-1:0] bags_reg[0:NUM_BANKS-1];
  reg [COUNT_W-1:0] bad_bags_reg[0:NUM_BANKS-1];
  reg [COUNT_W-1:0] sat_reg[0:NUM_BANKS-1];

  reg [`VD_RING_IDX_W-1:0] fetch_index_reg;
  reg [`VD_RING_IDX_W-1:0] consumer_reg;
  reg launch_bank_reg;
  reg head_reg;
  reg [1:0] seq_state_reg;

  // LOADER
  wire launch_ok = cfg_enable && init_done && !aborting_reg && !cfg_abort_req &&
      !clr_enable_reg && (cfg_ring_log2 != 4'd0) && (cfg_doorbell != fetch_index_reg) &&
      !busy_reg[launch_bank_reg];

  wire launched;
  wire desc_sent;
  wire desc_done;
  wire desc_err;
  wire desc_bad;
  wire [31:0] desc_tag;
  wire load_fail;
  wire load_fail_fetch;
  wire job_taken;
  wire load_bank;
  wire load_idle;

  // The units see the abort pulse before their idle outputs are trusted.
  wire drained = !abort_reg && units_idle && load_idle && (seq_state_reg == SEQ_IDLE);
  wire flush_start = aborting_reg && !flush_reg && drained;
  wire flush_end = flush_reg && (busy_reg == {NUM_BANKS{1'b0}}) && (seq_state_reg == SEQ_IDLE);

  vd_cmd_load #(
      .ROW_PORTS(ROW_PORTS)
  ) u_load (
      .clk             (clk),
      .rst_n           (rst_n),
      .launch_ok       (launch_ok),
      .launch_index    (fetch_index_reg),
      .launch_bank     (launch_bank_reg),
      .stop            (stop),
      .cfg_ring_base   (cfg_ring_base),
      .cfg_ring_log2   (cfg_ring_log2),
      .launched        (launched),
      .desc_sent       (desc_sent),
      .desc_done       (desc_done),
      .desc_err        (desc_err),
      .desc_bad        (desc_bad),
      .desc_tag        (desc_tag),
      .desc_record_addr(desc_record_addr),
      .load_fail       (load_fail),
      .load_fail_fetch (load_fail_fetch),
      .job_taken       (job_taken),
      .load_bank       (load_bank),
      .idle            (load_idle),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req_addr     (rd_req_addr),
      .rd_req_len      (rd_req_len),
      .rd_resp_valid   (rd_resp_valid),
      .rd_resp_data    (rd_resp_data),
      .rd_resp_err     (rd_resp_err),
      .rd_resp_last    (rd_resp_last),
      .tbl_wr_valid    (tbl_wr_valid),
      .tbl_wr_bank     (tbl_wr_bank),
      .tbl_wr_index    (tbl_wr_index),
      .tbl_wr_data     (tbl_wr_data),
      .tbl_wr_row1     (tbl_wr_row1),
      .fm_wr_valid     (fm_wr_valid),
      .fm_wr_bank      (fm_wr_bank),
      .fm_wr_index     (fm_wr_index),
      .fm_wr_data      (fm_wr_data),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job_bank        (job_bank),
      .job_data        (job_data),
      .ij_valid        (ij_valid),
      .ij_ready        (ij_ready),
      .ij_bank         (ij_bank),
      .ij_data         (ij_data),
      .cj_valid        (cj_valid),
      .cj_keep         (cj_keep)
  );

  assign cj_bank = load_bank;

  // WRITER EVENTS
  reg bag_valid_reg;
  reg bag_bank_reg;
  reg bag_bad_reg;
  reg [SAT_W-1:0] bag_sat_reg;
  reg drained_valid_reg;
  reg drained_bank_reg;
  reg drained_err_reg;
  reg rec_done_valid_reg;
  reg rec_done_bank_reg;
  reg rec_done_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bag_valid_reg      <= 1'b0;
      drained_valid_reg  <= 1'b0;
      rec_done_valid_reg <= 1'b0;
    end else begin
      bag_valid_reg      <= bag_done_valid;
      drained_valid_reg  <= job_drained_valid;
      rec_done_valid_reg <= rec_done_valid;
    end
  end

  always @(posedge clk) begin
    bag_bank_reg      <= bag_done_bank;
    bag_bad_reg       <= (bag_done_status[`VD_SW_CAUSE] != {`VD_CAUSE_W{1'b0}});
    bag_sat_reg       <= bag_done_status[`VD_SW_SAT];
    drained_bank_reg  <= job_drained_bank;
    drained_err_reg   <= job_drained_err;
    rec_done_bank_reg <= rec_done_bank;
    rec_done_err_reg  <= rec_done_err;
  end

  // RECORD SEQUENCER
  reg rec_valid_reg;
  reg rec_bank_reg;
  reg [`VD_ADDR_W-1:0] rec_addr_reg;
  reg [`VD_BUSDATA_W-1:0] rec_data_reg;
  reg [`VD_JOB_RES_W-1:0] rec_result_reg;
  reg job_valid_reg;
  reg [`VD_JOB_RES_W-1:0] job_result_reg;
  reg record_err_reg;

  wire head_go = busy_reg[head_reg] && final_reg[head_reg] && (!stop || flush_reg);
  wire head_skip = head_go && no_record_reg[head_reg];
  wire head_send = head_go && !no_record_reg[head_reg] && (seq_state_reg == SEQ_IDLE);
  wire rec_done_hit = rec_done_valid_reg && (rec_done_bank_reg == head_reg) &&
      (seq_state_reg == SEQ_WAIT);
  wire head_complete = rec_done_hit || (head_skip && (seq_state_reg == SEQ_IDLE));

  // Aborted wins over a write error, which wins over bad bags.
  reg [`VD_JOB_RES_W-1:0] head_result;
  always @(*) begin
    if (flush_reg) begin
      head_result = `VD_JOB_ABORTED;
    end else if (!running_reg[head_reg]) begin
      head_result = fetch_fail_reg[head_reg] ? `VD_JOB_DESC_FETCH : `VD_JOB_BAD_DESC;
    end else if (write_err_reg[head_reg]) begin
      head_result = `VD_JOB_WRITE_ERR;
    end else if (bad_bags_reg[head_reg] != {COUNT_W{1'b0}}) begin
      head_result = `VD_JOB_BAGS_BAD;
    end else begin
      head_result = `VD_JOB_OK;
    end
  end

  reg [`VD_BUSDATA_W-1:0] head_record;
  always @(*) begin
    head_record                  = {`VD_BUSDATA_W{1'b0}};
    head_record[`VD_SR_TAG]      = tag_reg[head_reg];
    head_record[`VD_SR_RESULT]   = head_result;
    head_record[`VD_SR_PROJ_ERR] = proj_err_reg[head_reg] && running_reg[head_reg] && !flush_reg;
    head_record[`VD_SR_BAGS]     = bags_reg[head_reg];
    head_record[`VD_SR_BAD_BAGS] = bad_bags_reg[head_reg];
    head_record[`VD_SR_SAT]      = sat_reg[head_reg];
    head_record[`VD_SR_CYCLES]   = elapsed_reg[head_reg];
    head_record[`VD_SR_RING_IDX] = ring_index_reg[head_reg];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_state_reg  <= SEQ_IDLE;
      rec_valid_reg  <= 1'b0;
      head_reg       <= 1'b0;
      consumer_reg   <= {`VD_RING_IDX_W{1'b0}};
      job_valid_reg  <= 1'b0;
      record_err_reg <= 1'b0;
    end else begin
      job_valid_reg  <= head_complete;
      record_err_reg <= rec_done_hit && rec_done_err_reg;
      if (head_complete) begin
        head_reg     <= !head_reg;
        consumer_reg <= consumer_reg + 1'b1;
      end

      case (seq_state_reg)
        SEQ_IDLE: begin
          if (head_send) begin
            seq_state_reg <= SEQ_REQ;
            rec_valid_reg <= 1'b1;
          end
        end

        // An abort takes back a record that was not yet accepted.
        SEQ_REQ: begin
          if (rec_ready) begin
            seq_state_reg <= SEQ_WAIT;
            rec_valid_reg <= 1'b0;
          end else if (abort_start) begin
            seq_state_reg <= SEQ_IDLE;
            rec_valid_reg <= 1'b0;
          end
        end

        SEQ_WAIT: begin
          if (rec_done_hit) begin
            seq_state_reg <= SEQ_IDLE;
          end
        end

        default: seq_state_reg <= SEQ_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (head_send) begin
      rec_bank_reg   <= head_reg;
      rec_addr_reg   <= {record_addr_reg[head_reg], {REC_ALIGN{1'b0}}};
      rec_data_reg   <= head_record;
      rec_result_reg <= head_result;
    end
    if (head_complete) begin
      job_result_reg <= (seq_state_reg == SEQ_WAIT) ? rec_result_reg : `VD_JOB_DESC_FETCH;
    end
  end

  assign rec_valid      = rec_valid_reg;
  assign rec_bank       = rec_bank_reg;
  assign rec_addr       = rec_addr_reg;
  assign rec_data       = rec_data_reg;
  assign evt_job_valid  = job_valid_reg;
  assign evt_job_result = job_result_reg;
  assign evt_record_err = record_err_reg;
  assign cmd_consumer   = consumer_reg;

  // LAUNCH
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_index_reg <= {`VD_RING_IDX_W{1'b0}};
      launch_bank_reg <= 1'b0;
    end else begin
      if (launched) begin
        fetch_index_reg <= fetch_index_reg + 1'b1;
        launch_bank_reg <= !launch_bank_reg;
      end
    end
  end

  // BANKS
  integer bank;
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= {NUM_BANKS{1'b0}};
      final_reg      <= {NUM_BANKS{1'b0}};
      running_reg    <= {NUM_BANKS{1'b0}};
      no_record_reg  <= {NUM_BANKS{1'b0}};
      fetch_fail_reg <= {NUM_BANKS{1'b0}};
      write_err_reg  <= {NUM_BANKS{1'b0}};
      proj_err_reg   <= {NUM_BANKS{1'b0}};
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        bags_reg[bank]     <= {COUNT_W{1'b0}};
        bad_bags_reg[bank] <= {COUNT_W{1'b0}};
        sat_reg[bank]      <= {COUNT_W{1'b0}};
      end
    end else begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (launched && (launch_bank_reg == bank[0])) begin
          busy_reg[bank]       <= 1'b1;
          final_reg[bank]      <= 1'b0;
          running_reg[bank]    <= 1'b0;
          no_record_reg[bank]  <= 1'b0;
          fetch_fail_reg[bank] <= 1'b0;
          write_err_reg[bank]  <= 1'b0;
          proj_err_reg[bank]   <= 1'b0;
          bags_reg[bank]       <= {COUNT_W{1'b0}};
          bad_bags_reg[bank]   <= {COUNT_W{1'b0}};
          sat_reg[bank]        <= {COUNT_W{1'b0}};
        end

        if (load_bank == bank[0]) begin
          if (desc_done && desc_err) begin
            final_reg[bank]     <= 1'b1;
            no_record_reg[bank] <= 1'b1;
          end else if (desc_done && desc_bad) begin
            final_reg[bank] <= 1'b1;
          end
          if (load_fail) begin
            final_reg[bank]      <= 1'b1;
            fetch_fail_reg[bank] <= load_fail_fetch;
          end
          if (job_taken) begin
            running_reg[bank] <= 1'b1;
          end
        end

        if (bag_valid_reg && (bag_bank_reg == bank[0]) && running_reg[bank] &&
            !final_reg[bank]) begin
          bags_reg[bank]     <= bags_reg[bank] + 1'b1;
          bad_bags_reg[bank] <= bad_bags_reg[bank] + {{(COUNT_W - 1) {1'b0}}, bag_bad_reg};
          sat_reg[bank]      <= sat_reg[bank] + {{(COUNT_W - SAT_W) {1'b0}}, bag_sat_reg};
        end

        if (pe_valid && (pe_bank == bank[0]) && busy_reg[bank] && !final_reg[bank]) begin
          proj_err_reg[bank] <= 1'b1;
        end

        if (drained_valid_reg && (drained_bank_reg == bank[0]) && running_reg[bank] &&
            !final_reg[bank]) begin
          final_reg[bank]     <= 1'b1;
          write_err_reg[bank] <= drained_err_reg;
        end

        // Every job still in flight when the abort drains gets its record now.
        if (flush_start && busy_reg[bank]) begin
          final_reg[bank] <= 1'b1;
        end

        if (head_complete && (head_reg == bank[0])) begin
          busy_reg[bank]  <= 1'b0;
          final_reg[bank] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (launched && (launch_bank_reg == bank[0])) begin
        ring_index_reg[bank] <= fetch_index_reg;
      end

      // Each bank counts its own job's cycles, so the record takes the count without a subtract
      // on the path from the head pointer.
      if (desc_sent && (load_bank == bank[0])) begin
        elapsed_reg[bank] <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (busy_reg[bank]) begin
        elapsed_reg[bank] <= elapsed_reg[bank] + 1'b1;
      end

      if (desc_done && (load_bank == bank[0])) begin
        tag_reg[bank]         <= desc_tag;
        record_addr_reg[bank] <= desc_record_addr[`VD_ADDR_W-1:REC_ALIGN];
      end
    end
  end

  // ABORT SEQUENCE
  always @(posedge clk) begin
    if (!rst_n) begin
      aborting_reg   <= 1'b0;
      abort_reg      <= 1'b0;
      flush_reg      <= 1'b0;
      clr_enable_reg <= 1'b0;
      abort_done_reg <= 1'b0;
    end else begin
      abort_reg      <= abort_start;
      clr_enable_reg <= flush_end;
      abort_done_reg <= flush_end;
      if (abort_start) begin
        aborting_reg <= 1'b1;
      end else if (flush_end) begin
        aborting_reg <= 1'b0;
      end
      if (flush_start) begin
        flush_reg <= 1'b1;
      end else if (flush_end) begin
        flush_reg <= 1'b0;
      end
    end
  end

  assign abort          = abort_reg;
  assign cmd_aborting   = aborting_reg;
  assign cmd_clr_enable = clr_enable_reg;
  assign evt_abort_done = abort_done_reg;

  // STATUS
  assign cmd_busy       = |busy_reg;
  assign cmd_sweep      = !init_done;
  assign cmd_idle       = !cmd_busy && load_idle && units_idle && !aborting_reg;

endmodule

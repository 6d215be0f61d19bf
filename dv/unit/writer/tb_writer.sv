// Unit testbench for the result writer.
`include "vd_defines.vh"

module tb_writer;

  localparam int JOBS = 60;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int IDLE_LIMIT = 2000;
  localparam longint PAGE = 4096;

  // DUT SIGNALS
  logic                     clk;
  logic                     rst_n;
  logic                     abort;
  wire                      idle;
  logic                     wq_valid;
  wire                      wq_ready;
  logic [`VD_BUSDATA_W-1:0] wq_data;
  logic                     wq_first;
  logic                     wq_last;
  logic                     wq_bank;
  logic [  `VD_BEATS_W-1:0] wq_beats;
  logic [   `VD_ADDR_W-1:0] wq_emb_addr;
  logic [   `VD_ADDR_W-1:0] wq_stat_addr;
  logic [             31:0] wq_status;
  logic                     wq_job_last;
  logic                     iw_valid;
  wire                      iw_ready;
  logic [`VD_BUSDATA_W-1:0] iw_data;
  logic [   `VD_ADDR_W-1:0] iw_addr;
  logic                     iw_last;
  logic                     iw_bank;
  logic                     iw_job_last;
  logic                     inter_open_valid;
  logic                     inter_open_bank;
  wire                      bag_done_valid;
  wire                      bag_done_bank;
  wire  [             31:0] bag_done_status;
  wire                      job_drained_valid;
  wire                      job_drained_bank;
  wire                      job_drained_err;
  logic                     rec_valid;
  wire                      rec_ready;
  logic                     rec_bank;
  logic [   `VD_ADDR_W-1:0] rec_addr;
  logic [`VD_BUSDATA_W-1:0] rec_data;
  wire                      rec_done_valid;
  wire                      rec_done_bank;
  wire                      rec_done_err;
  wire  [ `VD_BUS_ID_W-1:0] m_axi_awid;
  wire  [   `VD_ADDR_W-1:0] m_axi_awaddr;
  wire  [              7:0] m_axi_awlen;
  wire  [              2:0] m_axi_awsize;
  wire  [              1:0] m_axi_awburst;
  wire                      m_axi_awvalid;
  logic                     m_axi_awready;
  wire  [`VD_BUSDATA_W-1:0] m_axi_wdata;
  wire  [             31:0] m_axi_wstrb;
  wire                      m_axi_wlast;
  wire                      m_axi_wvalid;
  logic                     m_axi_wready;
  logic [ `VD_BUS_ID_W-1:0] m_axi_bid;
  logic [              1:0] m_axi_bresp;
  logic                     m_axi_bvalid;
  wire                      m_axi_bready;

  vd_writer dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_rst_n       (rst_n),
      .abort            (abort),
      .idle             (idle),
      .wq_valid         (wq_valid),
      .wq_ready         (wq_ready),
      .wq_data          (wq_data),
      .wq_first         (wq_first),
      .wq_last          (wq_last),
      .wq_bank          (wq_bank),
      .wq_beats         (wq_beats),
      .wq_emb_addr      (wq_emb_addr),
      .wq_stat_addr     (wq_stat_addr),
      .wq_status        (wq_status),
      .wq_job_last      (wq_job_last),
      .iw_valid         (iw_valid),
      .iw_ready         (iw_ready),
      .iw_data          (iw_data),
      .iw_addr          (iw_addr),
      .iw_last          (iw_last),
      .iw_bank          (iw_bank),
      .iw_job_last      (iw_job_last),
      .inter_open_valid (inter_open_valid),
      .inter_open_bank  (inter_open_bank),
      .bag_done_valid   (bag_done_valid),
      .bag_done_bank    (bag_done_bank),
      .bag_done_status  (bag_done_status),
      .job_drained_valid(job_drained_valid),
      .job_drained_bank (job_drained_bank),
      .job_drained_err  (job_drained_err),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_bank         (rec_bank),
      .rec_addr         (rec_addr),
      .rec_data         (rec_data),
      .rec_done_valid   (rec_done_valid),
      .rec_done_bank    (rec_done_bank),
      .rec_done_err     (rec_done_err),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready)
  );

  // JOBS AND BAGS
  class bag_item;
    int job;
    bit bank;
    int beats;  // 256-bit beats, twice the row beats
    longint emb_addr;
    longint stat_addr;
    bit [31:0] status;
    bit job_last;
    logic [`VD_BUSDATA_W-1:0] data[];
  endclass

  class burst_item;
    longint addr;
    int beats;
    logic [`VD_BUSDATA_W-1:0] data[];
  endclass

  class job_item;
    int index;
    bit bank;
    bit inter;
    burst_item bursts[$];
    int bags;
    bit aborted;
    bit err;
    bit drained;
    bit record_sent;
    bit record_done;
    int bags_done;
    longint stat_base;
    bag_item items[$];
  endclass

  // MEMORY MODEL
  byte mem_actual  [longint];
  int  write_count [longint];
  byte mem_expected[longint];
  int  owner_job   [longint];  // job of every expected byte, -1 for records

  // AXI SLAVE STATE
  typedef struct {
    int id;
    longint addr;
    int beats;
    int job;
    int record;
    bit err;
  } aw_t;

  typedef struct {
    logic [`VD_BUSDATA_W-1:0] data;
    logic [31:0] strb;
    bit last;
  } w_t;

  typedef struct {
    int id;
    bit err;
    int ready_cycle;
    int job;
    int record;
  } b_t;

  aw_t aw_queue[$];
  w_t w_queue[$];
  b_t b_pending[$];
  int current_beat;
  int emb_owner[longint][$];  // burst address to jobs, oldest first
  int line_owner[longint][$];  // status line address to jobs, oldest first
  int record_owner[longint];
  int inter_owner[longint][$];  // interaction burst address to jobs, oldest first

  // SCOREBOARD
  job_item jobs[$];
  job_item drain_order[$];
  bag_item done_order[$];
  int record_expected_bank[$];
  bit record_expected_err[$];
  int records_pending_b[$];  // record numbers in AW order
  int record_job[$];  // job of every record sent, -1 for extra ones

  int errors;
  int checks;
  int cycle_count;
  int last_activity;
  int aw_count;
  int w_count;
  int b_errors_injected;
  int splits;
  int aborts;
  int inter_jobs;
  int inter_bursts_done;
  int records_sent;
  int records_done;
  int aw_percent;
  int w_percent;
  int wq_percent;
  int error_percent;
  bit drop_input;
  bit abort_window;
  bit wq_fired;
  bit iw_fired;
  bit rec_fired;
  bit aw_pending_at_abort;
  bit b_fired;
  longint emb_next;
  longint stat_next;
  longint record_next;
  longint inter_next;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (m_axi_awvalid || m_axi_wvalid || m_axi_bvalid || wq_valid) last_activity <= cycle_count;
  end

  // JOB GENERATION
  function automatic job_item make_job(int index, int max_bags, int fixed_beats);
    job_item job;
    job = new();
    job.index = index;
    job.bank = index[0];
    job.bags = $urandom_range(max_bags, 1);

    // status bases are 32-byte aligned and leave the rest of the last line alone
    stat_next = (stat_next + 32 * $urandom_range(3, 1) + 31) & ~longint'(31);
    job.stat_base = stat_next;
    stat_next += 4 * job.bags;
    for (int k = 0; k < job.bags; k++) begin
      bag_item bag;
      int row_beats;
      bag = new();
      bag.job = index;
      bag.bank = job.bank;
      row_beats = (fixed_beats > 0) ? fixed_beats : $urandom_range(8, 1);
      bag.beats = 2 * row_beats;

      // some bags end just past a 4 KB page
      if ($urandom_range(4) == 0) begin
        longint page_end;
        page_end = (emb_next + PAGE) & ~(PAGE - 1);
        page_end = page_end - 64 * $urandom_range(row_beats, 1);
        if (page_end < emb_next) page_end += PAGE;
        emb_next = page_end;
      end
      bag.emb_addr = emb_next;
      emb_next += 64 * row_beats + 64 * $urandom_range(2);
      bag.stat_addr = job.stat_base + 4 * k;
      bag.status = {$urandom_range(512), 8'h00, 8'($urandom_range(3) == 0 ? $urandom : 0)};
      bag.job_last = (k == job.bags - 1);
      bag.data = new[bag.beats];
      foreach (bag.data[beat]) bag.data[beat] = {8{$urandom}};
      job.items.push_back(bag);
    end

    // interaction output of some jobs: bursts of 1 to 16 beats inside a 4 KB page
    job.inter = ($urandom_range(99) < 40);
    if (job.inter) begin
      int count;
      count = $urandom_range(6, 1);
      for (int n = 0; n < count; n++) begin
        burst_item burst;
        longint room;
        burst = new();
        if ($urandom_range(3) == 0) begin
          longint page_end;
          page_end = ((inter_next + PAGE) & ~(PAGE - 1)) - 32 * $urandom_range(4, 1);
          if (page_end < inter_next) page_end += PAGE;
          inter_next = page_end;
        end
        burst.addr = inter_next;
        burst.beats = $urandom_range(16, 1);
        room = (PAGE - (burst.addr % PAGE)) / 32;
        if (burst.beats > room) burst.beats = room;
        burst.data = new[burst.beats];
        foreach (burst.data[beat]) burst.data[beat] = {8{$urandom}};
        inter_next += 32 * burst.beats + 32 * $urandom_range(1);
        job.bursts.push_back(burst);
      end
    end
    return job;
  endfunction

  // Expected bytes and the owners of every burst and line of the job.
  function automatic void expect_job(job_item job);
    longint line;
    longint previous_line;
    previous_line = -1;
    foreach (job.items[k]) begin
      bag_item bag;
      longint  split_addr;
      bag = job.items[k];
      for (int beat = 0; beat < bag.beats; beat++) begin
        for (int b = 0; b < 32; b++) begin
          longint addr;
          addr = bag.emb_addr + 32 * beat + b;
          mem_expected[addr] = bag.data[beat][8*b+:8];
          owner_job[addr] = job.index;
        end
      end
      emb_owner[bag.emb_addr].push_back(job.index);
      split_addr = (bag.emb_addr + PAGE) & ~(PAGE - 1);
      if (split_addr < bag.emb_addr + 32 * bag.beats) emb_owner[split_addr].push_back(job.index);
      for (int b = 0; b < 4; b++) begin
        mem_expected[bag.stat_addr+b] = bag.status[8*b+:8];
        owner_job[bag.stat_addr+b] = job.index;
      end
      line = bag.stat_addr & ~longint'(31);
      if (line != previous_line) line_owner[line].push_back(job.index);
      previous_line = line;
    end
    foreach (job.bursts[n]) begin
      burst_item burst;
      burst = job.bursts[n];
      for (int beat = 0; beat < burst.beats; beat++) begin
        for (int b = 0; b < 32; b++) begin
          mem_expected[burst.addr+32*beat+b] = burst.data[beat][8*b+:8];
          owner_job[burst.addr+32*beat+b] = job.index;
        end
      end
      inter_owner[burst.addr].push_back(job.index);
    end
  endfunction

  // IW SOURCE
  // The interaction path names its job to the writer before the job's first bag.
  task automatic open_job(job_item job);
    if (!job.inter) return;
    inter_open_valid = 1'b1;
    inter_open_bank  = job.bank;
    @(negedge clk);
    inter_open_valid = 1'b0;
    inter_jobs++;
  endtask

  task automatic send_inter(job_item job);
    foreach (job.bursts[n]) begin
      burst_item burst;
      burst = job.bursts[n];
      for (int beat = 0; beat < burst.beats; beat++) begin
        while ($urandom_range(
            99
        ) >= wq_percent) begin
          iw_valid = 1'b0;
          @(negedge clk);
          if (drop_input) return;
        end
        iw_valid    = 1'b1;
        iw_data     = burst.data[beat];
        iw_addr     = burst.addr;
        iw_last     = (beat == burst.beats - 1);
        iw_bank     = job.bank;
        iw_job_last = (n == job.bursts.size() - 1);
        do begin
          @(negedge clk);
          if (drop_input) begin
            iw_valid = 1'b0;
            return;
          end
        end while (!iw_fired);
        iw_valid = 1'b0;
      end
      inter_bursts_done++;
    end
  endtask

  task automatic send_all(job_item job);
    open_job(job);
    fork
      send_job(job);
      send_inter(job);
    join
  endtask

  // WQ SOURCE
  task automatic send_job(job_item job);
    foreach (job.items[k]) begin
      bag_item bag;
      bag = job.items[k];
      for (int beat = 0; beat < bag.beats; beat++) begin
        while ($urandom_range(
            99
        ) >= wq_percent) begin
          wq_valid = 1'b0;
          @(negedge clk);
          if (drop_input) return;
        end
        wq_valid     = 1'b1;
        wq_data      = bag.data[beat];
        wq_first     = (beat == 0);
        wq_last      = (beat == bag.beats - 1);
        wq_bank      = bag.bank;
        wq_beats     = 4'(bag.beats / 2);
        wq_emb_addr  = bag.emb_addr;
        wq_stat_addr = bag.stat_addr;
        wq_status    = bag.status;
        wq_job_last  = bag.job_last;
        do begin
          @(negedge clk);
          if (drop_input) begin
            wq_valid = 1'b0;
            return;
          end
        end while (!wq_fired);
        wq_valid = 1'b0;
        if (beat == bag.beats - 1) done_order.push_back(bag);
      end
    end
  endtask

  always @(posedge clk) begin
    wq_fired <= wq_valid && wq_ready;
    iw_fired <= iw_valid && iw_ready;
    if (abort) drop_input <= 1'b1;
  end

  // AXI SLAVE
  function automatic void take_aw();
    aw_t aw;
    longint last_byte;
    aw.id = m_axi_awid;
    aw.addr = m_axi_awaddr;
    aw.beats = m_axi_awlen + 1;
    aw.job = -1;
    aw.record = -1;
    aw.err = ($urandom_range(99) < error_percent);
    aw_count++;
    checks++;
    if (m_axi_awsize !== 3'd5 || m_axi_awburst !== 2'b01) begin
      $error("AW size %0d burst %0d", m_axi_awsize, m_axi_awburst);
      errors++;
    end
    last_byte = aw.addr + 32 * aw.beats - 1;
    if ((aw.addr & ~(PAGE - 1)) != (last_byte & ~(PAGE - 1))) begin
      $error("AW at %h of %0d beats crosses 4 KB", aw.addr, aw.beats);
      errors++;
    end
    if (aw.addr % 32 != 0) begin
      $error("AW at %h not aligned", aw.addr);
      errors++;
    end

    // after an abort only the burst already on AW and records may follow
    if (abort_window && aw.id != `VD_WID_RECORD) begin
      if (aw_pending_at_abort) begin
        aw_pending_at_abort = 1'b0;
      end else begin
        $error("AW of ID %0d issued after the abort", aw.id);
        errors++;
      end
    end
    case (aw.id)
      `VD_WID_EMB: begin
        if (!emb_owner.exists(aw.addr) || emb_owner[aw.addr].size() == 0) begin
          $error("embedding burst at %h not expected", aw.addr);
          errors++;
        end else aw.job = emb_owner[aw.addr].pop_front();
        if (aw.addr % 64 != 0 && (aw.addr % PAGE) != 0) begin
          $error("embedding burst at %h not 64-byte aligned", aw.addr);
          errors++;
        end
        if ((aw.addr % PAGE) == 0 && aw.beats < 16) splits++;
      end
      `VD_WID_STATUS: begin
        if (aw.beats != 1 || !line_owner.exists(aw.addr) || line_owner[aw.addr].size() == 0) begin
          $error("status line at %h of %0d beats not expected", aw.addr, aw.beats);
          errors++;
        end else aw.job = line_owner[aw.addr].pop_front();
      end
      `VD_WID_INTER: begin
        if (!inter_owner.exists(aw.addr) || inter_owner[aw.addr].size() == 0) begin
          $error("interaction burst at %h not expected", aw.addr);
          errors++;
        end else aw.job = inter_owner[aw.addr].pop_front();
      end
      `VD_WID_RECORD: begin
        if (aw.beats != 1 || !record_owner.exists(aw.addr)) begin
          $error("record at %h not expected", aw.addr);
          errors++;
        end else aw.record = record_owner[aw.addr];
      end
      default: begin
        $error("AW with ID %0d", aw.id);
        errors++;
      end
    endcase
    aw_queue.push_back(aw);
  endfunction

  // W beats may come ahead of their AW, so both queues meet here.
  function automatic void match_beats();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      aw_t aw;
      w_t  w;
      aw = aw_queue[0];
      w  = w_queue.pop_front();
      w_count++;
      for (int b = 0; b < 32; b++) begin
        if (w.strb[b]) begin
          longint addr;
          addr = aw.addr + 32 * current_beat + b;
          mem_actual[addr] = w.data[8*b+:8];
          if (write_count.exists(addr)) write_count[addr]++;
          else write_count[addr] = 1;
        end
      end
      if ((aw.id == `VD_WID_EMB || aw.id == `VD_WID_INTER) && w.strb !== '1) begin
        $error("embedding or interaction beat with strobes %h", w.strb);
        errors++;
      end
      if (w.last !== (current_beat == aw.beats - 1)) begin
        $error("WLAST %b on beat %0d of %0d", w.last, current_beat, aw.beats);
        errors++;
      end
      current_beat++;
      if (current_beat == aw.beats) begin
        b_t b;
        void'(aw_queue.pop_front());
        current_beat = 0;
        b.id = aw.id;
        b.err = aw.err;
        b.job = aw.job;
        b.record = aw.record;
        b.ready_cycle = cycle_count + $urandom_range(30, 2);
        b_pending.push_back(b);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      current_beat = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) take_aw();
      if (abort) begin
        abort_window = 1'b1;
        aw_pending_at_abort = m_axi_awvalid && !m_axi_awready;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_t w;
        w.data = m_axi_wdata;
        w.strb = m_axi_wstrb;
        w.last = m_axi_wlast;
        w_queue.push_back(w);
      end
      match_beats();
    end
    b_fired <= m_axi_bvalid && m_axi_bready;
  end

  // B channel, in order per ID and in any order across IDs
  b_t b_current;
  always @(negedge clk) begin
    if (b_fired) m_axi_bvalid = 1'b0;
    if (rst_n && !m_axi_bvalid && b_pending.size() != 0) begin
      int pick;
      int id;
      pick = $urandom_range(b_pending.size() - 1);
      id   = b_pending[pick].id;
      foreach (b_pending[i]) begin
        if (b_pending[i].id == id) begin
          pick = i;
          break;
        end
      end
      if (b_pending[pick].ready_cycle <= cycle_count) begin
        b_current = b_pending[pick];
        b_pending.delete(pick);
        m_axi_bvalid = 1'b1;
        m_axi_bid = 4'(b_current.id);
        m_axi_bresp = b_current.err ? (($urandom_range(1) == 0) ? 2'b10 : 2'b11) : 2'b00;
        if (b_current.err) b_errors_injected++;
        if (b_current.job >= 0) jobs[b_current.job].err |= b_current.err;
        if (b_current.record >= 0) begin
          record_expected_err[b_current.record] = b_current.err;
        end
      end
    end
    m_axi_awready = ($urandom_range(99) < aw_percent);
    m_axi_wready  = ($urandom_range(99) < w_percent);
  end

  // DONE REPORTS
  always @(posedge clk) begin
    if (rst_n && !abort && bag_done_valid) begin
      bag_item bag;
      checks++;
      if (done_order.size() == 0) begin
        $error("bag done with none expected");
        errors++;
      end else begin
        bag = done_order.pop_front();
        if (bag_done_bank !== bag.bank || bag_done_status !== bag.status) begin
          $error("bag done bank %b status %h, expected %b %h", bag_done_bank, bag_done_status,
                 bag.bank, bag.status);
          errors++;
        end
        jobs[bag.job].bags_done++;
      end
    end
    if (rst_n && !abort && job_drained_valid) begin
      job_item job;
      checks++;
      if (drain_order.size() == 0) begin
        $error("job drained with none expected");
        errors++;
      end else begin
        job = drain_order.pop_front();
        job.drained = 1'b1;
        if (job_drained_bank !== job.bank || job_drained_err !== job.err) begin
          $error("job %0d drained bank %b err %b, expected %b %b", job.index, job_drained_bank,
                 job_drained_err, job.bank, job.err);
          errors++;
        end
        if (job.bags_done != job.bags) begin
          $error("job %0d drained after %0d of %0d bags done", job.index, job.bags_done, job.bags);
          errors++;
        end
        check_job_bytes(job, 1'b1);
      end
    end
    if (rst_n && rec_done_valid) begin
      int record;
      checks++;
      records_done++;
      if (records_pending_b.size() == 0) begin
        $error("record done with none outstanding");
        errors++;
      end else begin
        record = records_pending_b.pop_front();
        if (rec_done_bank !== record_expected_bank[record][0] ||
            rec_done_err !== record_expected_err[record]) begin
          $error("record %0d done bank %b err %b, expected %0d %b", record, rec_done_bank,
                 rec_done_err, record_expected_bank[record], record_expected_err[record]);
          errors++;
        end
        if (record_job[record] >= 0) jobs[record_job[record]].record_done = 1'b1;
      end
    end
  end

  // Every byte of a finished job is written once with its value. An aborted job may have bytes
  // missing but none wrong.
  function automatic void check_job_bytes(job_item job, bit complete);
    int missing;
    int wrong;
    missing = 0;
    wrong   = 0;
    foreach (owner_job[addr]) begin
      if (owner_job[addr] != job.index) continue;
      if (!write_count.exists(addr)) begin
        missing++;
      end else if (write_count[addr] != 1 || mem_actual[addr] !== mem_expected[addr]) begin
        wrong++;
      end
    end
    checks++;
    if (wrong != 0 || (complete && missing != 0)) begin
      $error("job %0d: %0d bytes wrong, %0d missing", job.index, wrong, missing);
      errors++;
    end
  endfunction

  // COMMAND SIDE
  task automatic send_record(bit bank);
    longint addr;
    addr = record_next;
    record_next += 32 * $urandom_range(3, 1);
    record_owner[addr] = records_sent;
    record_expected_bank.push_back(bank);
    record_expected_err.push_back(1'b0);
    for (int b = 0; b < 32; b++) owner_job[addr+b] = -1;
    rec_valid = 1'b1;
    rec_bank  = bank;
    rec_addr  = addr;
    rec_data  = {8{$urandom}};
    for (int b = 0; b < 32; b++) mem_expected[addr+b] = rec_data[8*b+:8];
    do @(negedge clk); while (!rec_fired);
    rec_valid = 1'b0;
    records_pending_b.push_back(records_sent);
    records_sent++;
  endtask

  always @(posedge clk) rec_fired <= rec_valid && rec_ready;

  // Records of drained jobs in job order, and extra requests, from one sender.
  int record_requests[$];  // bank of each record to send
  int record_request_job[$];

  initial begin
    rec_valid = 1'b0;
    rec_bank  = 1'b0;
    rec_addr  = '0;
    rec_data  = '0;
    forever begin
      @(negedge clk);
      foreach (jobs[j]) begin
        if (jobs[j].drained && !jobs[j].record_sent) begin
          jobs[j].record_sent = 1'b1;
          record_requests.push_back(jobs[j].bank);
          record_request_job.push_back(j);
          break;
        end
      end
      if (record_requests.size() != 0) begin
        repeat ($urandom_range(3)) @(negedge clk);
        record_job.push_back(record_request_job.pop_front());
        send_record(record_requests.pop_front());
      end
    end
  end

  task automatic wait_idle(int limit);
    int start;
    start = cycle_count;
    while (!(idle && aw_queue.size() == 0 && w_queue.size() == 0 && b_pending.size() == 0 &&
             !m_axi_bvalid && !rec_valid && !iw_valid)) begin
      @(negedge clk);
      if (cycle_count - start > limit) $fatal(1, "writer not idle after %0d cycles", limit);
    end
  endtask

  // Back-to-back bags of eight row beats into a ready bus.
  task automatic run_throughput(int index);
    job_item job;
    int start;
    int beats;
    aw_percent = 100;
    w_percent = 100;
    wq_percent = 100;
    error_percent = 0;
    job = make_job(index, 16, 8);
    jobs.push_back(job);
    expect_job(job);
    drain_order.push_back(job);
    beats = 0;
    foreach (job.items[k]) beats += job.items[k].beats;
    foreach (job.bursts[n]) beats += job.bursts[n].beats;
    start = cycle_count;
    send_all(job);
    while (!job.drained) @(negedge clk);
    checks++;
    if (w_count < beats || cycle_count - start > beats + 80) begin
      $error("%0d beats took %0d cycles", beats, cycle_count - start);
      errors++;
    end
  endtask

  // Abort in the middle of a job, with a record accepted just before it.
  task automatic run_abort(int index);
    job_item job;
    job = make_job(index, 30, 0);
    jobs.push_back(job);
    expect_job(job);
    drain_order.push_back(job);
    fork
      send_all(job);
      begin
        repeat ($urandom_range(300, 10)) @(negedge clk);

        // a record taken just before the abort must still be written
        if ($urandom_range(1) == 0) begin
          int sent;
          sent = records_sent;
          record_requests.push_back(1);
          record_request_job.push_back(-1);
          while (records_sent == sent) @(negedge clk);
        end
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        aborts++;
      end
    join

    // the abandoned job's writes may be partial but never wrong
    drain_order.delete();
    job.aborted = 1'b1;
    jobs[job.index].aborted = 1'b1;
    wait_idle(3000);
    done_order.delete();
    check_job_bytes(job, 1'b0);
    abort_window = 1'b0;
    drop_input   = 1'b0;
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    abort = 1'b0;
    wq_valid = 1'b0;
    wq_data = '0;
    wq_first = 1'b0;
    wq_last = 1'b0;
    wq_bank = 1'b0;
    wq_beats = '0;
    wq_emb_addr = '0;
    wq_stat_addr = '0;
    wq_status = '0;
    wq_job_last = 1'b0;
    iw_valid = 1'b0;
    iw_data = '0;
    iw_addr = '0;
    iw_last = 1'b0;
    iw_bank = 1'b0;
    iw_job_last = 1'b0;
    inter_open_valid = 1'b0;
    inter_open_bank = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    drop_input = 1'b0;
    abort_window = 1'b0;
    emb_next = 64'h0000_0001_0000_0000;
    stat_next = 64'h0000_0002_0000_0000;
    record_next = 64'h0000_0003_0000_0000;
    inter_next = 64'h0000_0004_0000_0000;
    aw_percent = 100;
    w_percent = 100;
    wq_percent = 100;
    error_percent = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_throughput(0);

    // jobs back to back on alternating banks
    for (int index = 1; index < JOBS; index++) begin
      job_item job;
      if (index % 10 == 0) begin
        aw_percent = $urandom_range(100, 20);
        w_percent = $urandom_range(100, 20);
        wq_percent = $urandom_range(100, 30);
        error_percent = $urandom_range(8);
      end
      if (index % 15 == 7) begin
        wait_idle(20000);
        run_abort(jobs.size());
        continue;
      end

      // two jobs in flight at most, as the command processor allows
      while (jobs.size() >= 2 && !(jobs[jobs.size()-2].record_done || jobs[jobs.size()-2].aborted))
      @(negedge clk);
      job = make_job(jobs.size(), 40, 0);
      jobs.push_back(job);
      expect_job(job);
      drain_order.push_back(job);
      send_all(job);
    end

    wait_idle(20000);
    repeat (50) @(negedge clk);

    // final accounting
    foreach (jobs[j]) begin
      if (!jobs[j].drained && !jobs[j].aborted) begin
        $error("job %0d never drained", j);
        errors++;
      end
    end
    foreach (write_count[addr]) begin
      if (!owner_job.exists(addr)) begin
        $error("byte %h written outside every output", addr);
        errors++;
        break;
      end
    end
    if (records_done != records_sent) begin
      $error("%0d records sent, %0d done", records_sent, records_done);
      errors++;
    end
    $display("jobs %0d, AW %0d, W %0d, splits %0d, B errors %0d, records %0d, aborts %0d",
             jobs.size(), aw_count, w_count, splits, b_errors_injected, records_done, aborts);
    $display("interaction jobs %0d, interaction bursts %0d", inter_jobs, inter_bursts_done);
    if (splits == 0 || b_errors_injected == 0 || aborts == 0 || records_done == 0 ||
        inter_jobs < 5 || inter_bursts_done < 10) begin
      $error("a corner case was not reached");
      errors++;
    end
    if (checks == 0) begin
      $error("no checks ran");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

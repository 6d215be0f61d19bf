// AXI4-LITE DRIVER
class vd_lite_txn;
  bit write;
  bit [11:0] address;
  bit [31:0] data;
  bit [3:0] strb = 4'hF;
  int aw_delay;
  int w_delay;
  int ready_delay;
  bit done;
  bit dropped;  // on the bus when a reset came
  bit [31:0] rdata;
  longint accept_cycle = -1;
  longint done_cycle = -1;
endclass

class vd_lite;
  int delay_max = 3;
  vd_lite_txn write_queue[$];
  vd_lite_txn read_queue[$];
  vd_lite_txn write_current;
  vd_lite_txn read_current;
  bit aw_done;
  bit w_done;
  lite_req_t out;
  longint writes_done;
  longint reads_done;

  function new();
    out = '0;
  endfunction

  function vd_lite_txn post(bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strb,
                            bit no_delay);
    vd_lite_txn txn = new();
    txn.write = write;
    txn.address = address;
    txn.data = data;
    txn.strb = strb;
    txn.aw_delay = no_delay ? 0 : $urandom_range(delay_max, 0);
    txn.w_delay = no_delay ? 0 : $urandom_range(delay_max, 0);
    txn.ready_delay = no_delay ? 0 : $urandom_range(delay_max, 0);
    if (write) write_queue.push_back(txn);
    else read_queue.push_back(txn);
    return txn;
  endfunction

  // A reset drops the transfer on the bus, and queued transfers wait for the reset to end
  function void drop_current();
    if (write_current != null) write_current.dropped = 1;
    if (read_current != null) read_current.dropped = 1;
    write_current = null;
    read_current = null;
    out = '0;
  endfunction

  function lite_req_t tick(lite_rsp_t in, bit in_reset, bit reset_next, longint cycle);
    if (in_reset) drop_current();
    if (reset_next) begin
      out = '0;
      return out;
    end

    // WRITE CHANNELS
    if (write_current != null) begin
      if (out.awvalid && in.awready) begin
        out.awvalid = 0;
        aw_done = 1;
      end
      if (out.wvalid && in.wready) begin
        out.wvalid = 0;
        w_done = 1;
      end
      if (aw_done && w_done && write_current.accept_cycle < 0) write_current.accept_cycle = cycle;
      if (out.bready && in.bvalid) begin
        vd_log::check(aw_done && w_done, "register slave: B before both AW and W");
        vd_log::check(in.bresp == RESP_OKAY, $sformatf("register slave: bresp %0d", in.bresp));
        vd_log::debug($sformatf(
                      "register write 0x%03h = 0x%08h", write_current.address, write_current.data));
        write_current.done = 1;
        write_current.done_cycle = cycle;
        write_current = null;
        out.bready = 0;
        writes_done++;
      end
    end else if (!in_reset) begin
      vd_log::check(!in.bvalid, "register slave: B without a write");
    end
    if (write_current == null && write_queue.size() != 0) begin
      write_current = write_queue.pop_front();
      aw_done = 0;
      w_done = 0;
    end
    if (write_current != null) begin
      if (!aw_done && !out.awvalid) begin
        if (write_current.aw_delay == 0) begin
          out.awvalid = 1;
          out.awaddr  = write_current.address;
        end else write_current.aw_delay--;
      end
      if (!w_done && !out.wvalid) begin
        if (write_current.w_delay == 0) begin
          out.wvalid = 1;
          out.wdata  = write_current.data;
          out.wstrb  = write_current.strb;
        end else write_current.w_delay--;
      end
      if (!out.bready) begin
        if (write_current.ready_delay == 0) out.bready = 1;
        else write_current.ready_delay--;
      end
    end

    // READ CHANNELS
    if (read_current != null) begin
      if (out.arvalid && in.arready) begin
        out.arvalid = 0;
        read_current.accept_cycle = cycle;
      end
      if (out.rready && in.rvalid) begin
        vd_log::check(read_current.accept_cycle >= 0, "register slave: R before AR");
        vd_log::check(in.rresp == RESP_OKAY, $sformatf("register slave: rresp %0d", in.rresp));
        read_current.rdata = in.rdata;
        read_current.done = 1;
        read_current.done_cycle = cycle;
        read_current = null;
        out.rready = 0;
        reads_done++;
      end
    end else if (!in_reset) begin
      vd_log::check(!in.rvalid, "register slave: R without a read");
    end
    if (read_current == null && read_queue.size() != 0) read_current = read_queue.pop_front();
    if (read_current != null) begin
      if (read_current.accept_cycle < 0 && !out.arvalid) begin
        if (read_current.aw_delay == 0) begin
          out.arvalid = 1;
          out.araddr  = read_current.address;
        end else read_current.aw_delay--;
      end
      if (!out.rready) begin
        if (read_current.ready_delay == 0) out.rready = 1;
        else read_current.ready_delay--;
      end
    end
    return out;
  endfunction
endclass

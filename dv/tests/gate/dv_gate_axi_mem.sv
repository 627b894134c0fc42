// AXI4 memory for netlist tests

// Inputs are sampled at the falling clock edge and outputs change after the
// rising edge, so no race with the zero-delay netlist can move a handshake.
module dv_gate_axi_mem
  import dv_pkg::AXI_ADDR_W;
  import dv_pkg::AXI_DATA_W;
  import dv_pkg::AXI_STRB_W;
  import dv_pkg::AXI_ID_W;
  import dv_pkg::AXI_LEN_W;
  import dv_pkg::AXI_MAX_BEATS;
#(
    parameter int unsigned READ_LATENCY  = 20,
    parameter int unsigned WRITE_LATENCY = 8,
    parameter int unsigned STALL_PERCENT = 10,
    parameter int unsigned QUEUE_DEPTH   = 8,
    parameter bit          IN_ORDER      = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awlock,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arlock,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam int unsigned LINE_SHIFT = 6;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned BEAT_SIZE = 6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;
  localparam int unsigned READ_ID_LAST = 32;
  localparam int unsigned WRITE_ID_LAST = 15;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    longint unsigned       ready;
    logic [1:0]            resp;
  } burst_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] lo;
    logic [AXI_ADDR_W-1:0] hi;
    logic [1:0]            resp;
    bit                    on_read;
    bit                    on_write;
  } error_region_t;

  logic [AXI_DATA_W-1:0] lines[longint unsigned];
  int unsigned violations;
  bit was_reset;
  longint unsigned cycle;

  burst_t read_queue[$];
  burst_t write_queue[$];
  burst_t response_queue[$];
  int unsigned read_beat;
  int unsigned write_beat;
  int read_index;
  int response_index;
  logic [1:0] read_resp;

  // Timing, from the parameters unless a plusarg names another
  int unsigned read_latency = READ_LATENCY;
  int unsigned write_latency = WRITE_LATENCY;
  int unsigned r_stall_percent = STALL_PERCENT;
  int unsigned other_stall_percent = STALL_PERCENT;
  int unsigned queue_depth = QUEUE_DEPTH;
  bit in_order = IN_ORDER;
  int unsigned read_jitter = 0;
  int unsigned write_jitter = 0;
  int unsigned b_stall_percent = STALL_PERCENT;
  bit b_in_order = 1'b1;
  error_region_t errors[$];

  // Bursts served, and those that passed an older ready burst or met an error
  int unsigned read_bursts = 0;
  int unsigned reads_passing = 0;
  int unsigned write_bursts = 0;
  int unsigned responses_passing = 0;
  int unsigned error_beats = 0;
  int unsigned error_responses = 0;

  final begin
    $display(
        "axi memory: %0d read bursts (%0d out of order), %0d write bursts (%0d B out of order)",
        read_bursts, reads_passing, write_bursts, responses_passing);
    $display("axi memory: %0d read beats and %0d write responses answered with an error",
             error_beats, error_responses);
  end

  // First DMA read request and last DMA store response, -1 until seen
  longint first_read = -1;
  longint last_store = -1;

  initial begin
    int unsigned value;
    if ($value$plusargs("read_latency=%d", value)) read_latency = value;
    if ($value$plusargs("write_latency=%d", value)) write_latency = value;
    if ($value$plusargs("r_stall=%d", value)) r_stall_percent = value;
    if ($value$plusargs("other_stall=%d", value)) other_stall_percent = value;
    if ($value$plusargs("queue_depth=%d", value)) queue_depth = value;
    if ($value$plusargs("in_order=%d", value)) in_order = value != 0;
    b_stall_percent = other_stall_percent;
    if ($value$plusargs("read_jitter=%d", value)) read_jitter = value;
    if ($value$plusargs("write_jitter=%d", value)) write_jitter = value;
    if ($value$plusargs("b_stall=%d", value)) b_stall_percent = value;
    if ($value$plusargs("b_in_order=%d", value)) b_in_order = value != 0;
    $display("axi memory: read latency %0d, write latency %0d, %0d bursts queued, %s", read_latency,
             write_latency, queue_depth, in_order ? "in order" : "ready bursts in any order");
    $display("axi memory: R stalls %0d%%, other stalls %0d%%", r_stall_percent,
             other_stall_percent);
    if (read_jitter != 0 || write_jitter != 0 || b_stall_percent != other_stall_percent ||
        !b_in_order) begin
      $display("axi memory: read jitter %0d, write jitter %0d, B stalls %0d%%, B %s", read_jitter,
               write_jitter, b_stall_percent, b_in_order ? "in order" : "ready IDs in any order");
    end
    load_errors();
  end

  // Read error regions from +errors, one "lo hi resp on_read on_write" line each, in hex
  function automatic void load_errors();
    string path;
    int handle;
    error_region_t region;
    if (!$value$plusargs("errors=%s", path)) return;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "axi memory: cannot open %s", path);
    end
    while ($fscanf(
        handle,
        "%h %h %h %h %h\n",
        region.lo,
        region.hi,
        region.resp,
        region.on_read,
        region.on_write
    ) == 5) begin
      errors.push_back(region);
      $display("axi memory: bytes 0x%h to 0x%h answer %0d on%s%s", region.lo, region.hi - 1,
               region.resp, region.on_read ? " reads" : "", region.on_write ? " writes" : "");
    end
    $fclose(handle);
  endfunction

  // Response of an access to bytes [lo, hi): the first region that it touches
  function automatic logic [1:0] error_resp(logic [AXI_ADDR_W-1:0] lo, logic [AXI_ADDR_W-1:0] hi,
                                            bit write);
    foreach (errors[index]) begin
      if ((write ? errors[index].on_write : errors[index].on_read) && lo < errors[index].hi &&
          errors[index].lo < hi) begin
        return errors[index].resp;
      end
    end
    return dv_pkg::AXI_RESP_OKAY;
  endfunction

  // Inputs as the next rising edge sees them
  logic [AXI_ID_W-1:0] awid_s, arid_s;
  logic [AXI_ADDR_W-1:0] awaddr_s, araddr_s;
  logic [AXI_LEN_W-1:0] awlen_s, arlen_s;
  logic [2:0] awsize_s, arsize_s, awprot_s, arprot_s;
  logic [1:0] awburst_s, arburst_s;
  logic awlock_s, arlock_s;
  logic [3:0] awcache_s, arcache_s;
  logic awvalid_s, wvalid_s, bready_s, arvalid_s, rready_s, wlast_s;
  logic [AXI_DATA_W-1:0] wdata_s;
  logic [AXI_STRB_W-1:0] wstrb_s;

  always @(negedge clk) begin
    awid_s    <= awid;
    awaddr_s  <= awaddr;
    awlen_s   <= awlen;
    awsize_s  <= awsize;
    awburst_s <= awburst;
    awlock_s  <= awlock;
    awcache_s <= awcache;
    awprot_s  <= awprot;
    awvalid_s <= awvalid;
    wdata_s   <= wdata;
    wstrb_s   <= wstrb;
    wlast_s   <= wlast;
    wvalid_s  <= wvalid;
    bready_s  <= bready;
    arid_s    <= arid;
    araddr_s  <= araddr;
    arlen_s   <= arlen;
    arsize_s  <= arsize;
    arburst_s <= arburst;
    arlock_s  <= arlock;
    arcache_s <= arcache;
    arprot_s  <= arprot;
    arvalid_s <= arvalid;
    rready_s  <= rready;
  end

  function automatic void violation(string text);
    violations++;
    $display("axi memory: violation at cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit stall(int unsigned percent = other_stall_percent);
    return $urandom_range(99) < percent;
  endfunction

  // Pick the next read burst to send, -1 if none is ready. Out of order, a
  // ready burst goes only when no older burst of its ID waits, as AXI requires.
  function automatic int next_read();
    bit blocked[int unsigned];
    int ready  [$];
    if (in_order) begin
      return read_queue.size() > 0 && read_queue[0].ready <= cycle ? 0 : -1;
    end
    foreach (read_queue[index]) begin
      if (!blocked.exists(read_queue[index].id) && read_queue[index].ready <= cycle) begin
        ready.push_back(index);
      end
      blocked[read_queue[index].id] = 1'b1;
    end
    return ready.size() > 0 ? ready[$urandom_range(ready.size()-1)] : -1;
  endfunction

  // Latency plus a random part of up to jitter cycles. The random number is
  // drawn only with jitter, so that runs without it keep their stall pattern.
  function automatic longint unsigned delay(int unsigned latency, int unsigned jitter);
    return latency + (jitter != 0 ? $urandom_range(jitter) : 0);
  endfunction

  // Response of a whole burst, from the lines that it covers
  function automatic logic [1:0] burst_resp(burst_t item, bit write);
    logic [AXI_ADDR_W-1:0] first;
    first = item.addr >> LINE_SHIFT << LINE_SHIFT;
    return error_resp(first, first + (item.beats << LINE_SHIFT), write);
  endfunction

  // Pick the next write response, -1 if none is ready; the oldest of its ID first
  function automatic int next_response();
    bit blocked[int unsigned];
    int ready  [$];
    if (b_in_order) begin
      return response_queue.size() > 0 && response_queue[0].ready <= cycle ? 0 : -1;
    end
    foreach (response_queue[index]) begin
      if (!blocked.exists(response_queue[index].id) && response_queue[index].ready <= cycle) begin
        ready.push_back(index);
      end
      blocked[response_queue[index].id] = 1'b1;
    end
    return ready.size() > 0 ? ready[$urandom_range(ready.size()-1)] : -1;
  endfunction

  // Load a start image of "address data" lines
  function automatic void load(string path);
    int handle;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    int count;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $error("axi memory: cannot open %s", path);
      return;
    end
    while ($fscanf(
        handle, "%h %h\n", addr, data
    ) == 2) begin
      lines[addr>>LINE_SHIFT] = data;
      count++;
    end
    $fclose(handle);
    $display("axi memory: %0d lines loaded from %s", count, path);
  endfunction

  // Write every line held, as "M address data"
  function automatic void dump(int handle);
    foreach (lines[line]) begin
      $fdisplay(handle, "M %016h %h", line << LINE_SHIFT, lines[line]);
    end
    $fdisplay(handle, "W %0d %0d", first_read, last_store);
    for (int index = 0; index < violations; index++) begin
      $fdisplay(handle, "V axi rule broken, see the simulation log");
    end
  endfunction

  // Check a request against the interface rules
  function automatic burst_t request(
      string side, logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
      logic [2:0] size, logic [1:0] burst, logic lock, logic [3:0] cache, logic [2:0] prot,
      int unsigned id_last, int unsigned latency);
    burst_t item;
    logic [AXI_ADDR_W-1:0] first;
    logic [AXI_ADDR_W-1:0] last;
    item.id = id;
    item.addr = addr;
    item.beats = int'(len) + 1;
    item.ready = cycle + latency;
    item.resp = dv_pkg::AXI_RESP_OKAY;
    first = addr >> LINE_SHIFT << LINE_SHIFT;
    last = first + (item.beats << LINE_SHIFT) - 1;
    if ($isunknown({id, addr, len, size, burst, lock, cache, prot})) begin
      violation($sformatf("%s with unknown fields at 0x%h", side, addr));
    end
    if (size != BEAT_SIZE || burst != BURST_INCR) begin
      violation($sformatf("%s at 0x%h: size %0d burst %0d", side, addr, size, burst));
    end
    if (item.beats > AXI_MAX_BEATS) begin
      violation($sformatf("%s at 0x%h: %0d beats", side, addr, item.beats));
    end
    if (first >> PAGE_SHIFT != last >> PAGE_SHIFT) begin
      violation($sformatf("%s at 0x%h: %0d beats cross a 4 KiB boundary", side, addr, item.beats));
    end
    if (lock != 1'b0 || cache != CACHE_MODIFIABLE_BUFFERABLE || prot != 3'd0) begin
      violation($sformatf("%s at 0x%h: lock %0d cache %0d prot %0d", side, addr, lock, cache, prot
                ));
    end
    if (id > id_last && !(side == "aw" && (id == dv_pkg::ID_CMD_WR || id == dv_pkg::ID_DRAIN_WR))) begin
      violation($sformatf("%s at 0x%h: id %0d", side, addr, id));
    end
    return item;
  endfunction

  // Merge one write beat under its strobes
  function automatic void store(logic [AXI_ADDR_W-1:0] line, logic [AXI_DATA_W-1:0] data,
                                logic [AXI_STRB_W-1:0] strobe);
    logic [AXI_DATA_W-1:0] word;
    word = lines.exists(line) ? lines[line] : '0;
    for (int index = 0; index < AXI_STRB_W; index++) begin
      if (strobe[index] === 1'b1) begin
        word[8*index+:8] = data[8*index+:8];
      end else if (strobe[index] !== 1'b0) begin
        violation($sformatf("unknown strobe bit %0d at line 0x%h", index, line << LINE_SHIFT));
      end
    end
    lines[line] = word;
  endfunction

  // Check the valids are known once the first reset has ended
  always @(posedge clk) begin
    if (rst_n === 1'b1 && was_reset && $isunknown(
            {awvalid_s, wvalid_s, bready_s, arvalid_s, rready_s}
        )) begin
      violation("unknown valid or ready from the master");
    end
  end

  // Channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_reset <= 1'b1;
      cycle <= 0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      read_queue.delete();
      write_queue.delete();
      response_queue.delete();
      read_beat = 0;
      write_beat = 0;
      read_index = -1;
      response_index = -1;
    end else begin
      cycle <= cycle + 1;

      // Take read requests
      if (arvalid_s === 1'b1 && arready) begin
        read_queue.push_back(request(
                             "ar",
                             arid_s,
                             araddr_s,
                             arlen_s,
                             arsize_s,
                             arburst_s,
                             arlock_s,
                             arcache_s,
                             arprot_s,
                             READ_ID_LAST,
                             delay(
                                 read_latency, read_jitter)
                             ));
        if (first_read < 0 && arid_s < READ_ID_LAST) first_read = cycle;
      end
      arready <= read_queue.size() < queue_depth && !stall();

      // Send read beats, a burst at a time
      if (rvalid && rready_s === 1'b1) begin
        read_beat++;
        if (read_beat == read_queue[read_index].beats) begin
          read_queue.delete(read_index);
          read_beat  = 0;
          read_index = -1;
        end
      end
      if (!(rvalid && rready_s !== 1'b1)) begin
        if (read_index < 0) begin
          read_index = next_read();
          if (read_index > 0) reads_passing++;
          if (read_index >= 0) read_bursts++;
        end
        if (read_index >= 0 && !stall(r_stall_percent)) begin
          automatic longint unsigned line = (read_queue[read_index].addr >> LINE_SHIFT) + read_beat;
          rvalid <= 1'b1;
          rid <= read_queue[read_index].id;
          read_resp = error_resp(line << LINE_SHIFT, (line + 1) << LINE_SHIFT, 1'b0);
          rdata <= lines.exists(line) && read_resp == dv_pkg::AXI_RESP_OKAY ? lines[line] : '0;
          rresp <= read_resp;
          if (read_resp != dv_pkg::AXI_RESP_OKAY) error_beats++;
          rlast <= read_beat + 1 == read_queue[read_index].beats;
        end else begin
          rvalid <= 1'b0;
        end
      end

      // Take write requests
      if (awvalid_s === 1'b1 && awready) begin
        write_queue.push_back(request(
                              "aw",
                              awid_s,
                              awaddr_s,
                              awlen_s,
                              awsize_s,
                              awburst_s,
                              awlock_s,
                              awcache_s,
                              awprot_s,
                              WRITE_ID_LAST,
                              write_latency
                              ));
        write_queue[$].resp = burst_resp(write_queue[$], 1'b1);
      end
      awready <= write_queue.size() < queue_depth && !stall();

      // Take write beats for the oldest request
      if (wvalid_s === 1'b1 && wready) begin
        // Drop the beats of a burst that answers with an error
        if (write_queue[0].resp == dv_pkg::AXI_RESP_OKAY) begin
          store((write_queue[0].addr >> LINE_SHIFT) + write_beat, wdata_s, wstrb_s);
        end
        write_beat++;
        if (wlast_s !== (write_beat == write_queue[0].beats)) begin
          violation($sformatf(
                    "wlast %b on beat %0d of %0d at 0x%h",
                    wlast_s,
                    write_beat,
                    write_queue[0].beats,
                    write_queue[0].addr
                    ));
        end
        if (write_beat == write_queue[0].beats) begin
          automatic burst_t done = write_queue.pop_front();
          done.ready = cycle + delay(write_latency, write_jitter);
          response_queue.push_back(done);
          write_beat = 0;
        end
      end
      wready <= write_queue.size() > 0 && !stall();

      // Send write responses
      if (bvalid && bready_s === 1'b1) begin
        if (bid <= WRITE_ID_LAST) last_store = cycle;
        response_queue.delete(response_index);
        response_index = -1;
      end
      if (!(bvalid && bready_s !== 1'b1)) begin
        if (response_index < 0) begin
          response_index = next_response();
          if (response_index > 0) responses_passing++;
          if (response_index >= 0) begin
            write_bursts++;
            if (response_queue[response_index].resp != dv_pkg::AXI_RESP_OKAY) error_responses++;
          end
        end
        if (response_index >= 0 && !stall(b_stall_percent)) begin
          bvalid <= 1'b1;
          bid <= response_queue[response_index].id;
          bresp <= response_queue[response_index].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule

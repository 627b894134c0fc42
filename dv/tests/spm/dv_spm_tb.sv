// Scratchpad unit testbench

// The model keeps ports, words and cycles in int and longint, updates its
// state in the sampling process with blocking assignments, and drives the
// asynchronous reset itself.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */

module dv_spm_tb;

  import dv_pkg::SPM_PORTS;
  import dv_pkg::SPM_PORT_A_SECOND0;
  import dv_pkg::SPM_PORT_B0;
  import dv_pkg::SPM_PORT_RELOAD;
  import dv_pkg::SPM_PORT_DMA_RD0;
  import dv_pkg::SPM_WORD_W;
  import dv_pkg::SPM_WORD_BYTES;
  import dv_pkg::SPM_WADDR_W;
  import dv_pkg::dv_spm_req_t;
  import dv_pkg::dv_spm_rsp_t;

  parameter int unsigned BANKS = 4;
  parameter int unsigned BANK_WORDS = 256;

  localparam int PORTS = SPM_PORTS;
  localparam int WORDS = BANKS * BANK_WORDS;
  localparam int BYTES = SPM_WORD_BYTES;

  // Port timing and bounds from the specification
  localparam longint READ_LATENCY = 6;
  localparam longint FULL_LATENCY = 3;
  localparam longint PARTIAL_LATENCY = 5;
  localparam longint GRANT_TO_RETURN = 5;
  localparam int AGE_LIMIT = 16;
  localparam int DMA_READ_AGE_LIMIT = 4;
  localparam int OPERAND_BOUND = 239;
  localparam int LOWER_BOUND = 99;

  localparam int CLASS_OPERAND = 0;
  localparam int CLASS_ENGINE = 1;
  localparam int CLASS_DMA = 2;
  localparam int CLASSES = 3;

  typedef logic [SPM_WORD_W-1:0] word_t;
  typedef logic [BYTES-1:0] mask_t;

  // Address choice
  typedef enum int {
    ADDR_ANY,
    ADDR_BANK
  } addr_mode_e;

  typedef struct {
    int unsigned port;
    int word;
    word_t data;
    mask_t mask;
    longint accept;
    longint confirm;
    bit abandoned;
  } write_t;

  typedef struct {
    int word;
    longint accept;
  } read_t;

  typedef struct {
    int word;
    longint accept;
    bit partial;
  } pend_write_t;

  // One request in port order, for the wait measurement
  typedef struct {
    bit read;
    longint accept;
    longint grant;
  } order_t;

  logic clk;
  logic rst_n;
  logic [PORTS-1:0] port_spm_valid;
  logic [PORTS-1:0] spm_port_ready;
  dv_spm_req_t port_spm_req[PORTS];
  dv_spm_rsp_t spm_port_rsp[PORTS];

  dv_spm #(
      .BANKS     (BANKS),
      .BANK_WORDS(BANK_WORDS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_spm_valid(port_spm_valid),
      .spm_port_ready(spm_port_ready),
      .port_spm_req  (port_spm_req),
      .spm_port_rsp  (spm_port_rsp)
  );

  // Checking model state
  write_t writes[int];
  int history[int][$];
  int pend_write_id[PORTS][$];
  pend_write_t pend_write[PORTS][$];
  read_t pend_read[PORTS][$];
  order_t order[PORTS][$];
  longint last_grant[PORTS];
  longint cycle;
  longint reset_time;
  int next_write_id;
  int errors;
  int reads_checked;
  int writes_confirmed;
  int max_wait[CLASSES];
  int run_max_wait[CLASSES];
  int min_wait[CLASSES];
  int wait_count[CLASSES];
  int returned_words[int];
  word_t expect_value[int];
  int joined_reads;

  // Stimulus controls
  int rate[PORTS];
  int write_pct[PORTS];
  int partial_pct[PORTS];
  int max_out[PORTS];
  addr_mode_e addr_mode[PORTS];
  int target[PORTS];
  int hot_pct;
  int hot_words[8];
  bit stim_on;
  bit measure_on;
  bit exact_latency;
  int measure_min_wait[CLASSES];
  int done_issuing[PORTS];
  int issue_limit[PORTS];

  // Writes cut by reset
  typedef struct {
    int word;
    word_t old_word;
    word_t new_word;
    bit partial;
  } cut_write_t;

  word_t image[int];
  bit image_on;
  bit readback_on;
  int readback_word[PORTS][$];
  word_t readback_data[int];
  int cut_whole[2];
  int cut_none[2];

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic int port_class(int port);
    if (port < SPM_PORT_RELOAD) return CLASS_OPERAND;
    if (port < SPM_PORT_DMA_RD0) return CLASS_ENGINE;
    return CLASS_DMA;
  endfunction

  function automatic bit is_dma_read(int port);
    return port >= SPM_PORT_DMA_RD0 && port < dv_pkg::SPM_PORT_DMA_WR0;
  endfunction

  function automatic int class_bound(int port);
    return (port_class(port) == CLASS_OPERAND) ? OPERAND_BOUND : LOWER_BOUND;
  endfunction

  // Word address of a row in a bank, from the address map
  function automatic int word_in_bank(int bank, int row);
    int high;
    int low;
    high = row % BANKS;
    low  = bank ^ high ^ ((high % 2) * (BANKS / 2));
    return row * BANKS + low;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  // Ordering rules of the specification
  function automatic bit write_before_write(int first, int second);
    if (writes[first].confirm >= 0 && writes[first].confirm <= writes[second].accept) return 1'b1;
    if (writes[first].port == writes[second].port && writes[first].accept < writes[second].accept)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit write_before_read(int id, int port, longint accept);
    if (writes[id].confirm >= 0 && writes[id].confirm <= accept) return 1'b1;
    if (writes[id].port == port && writes[id].accept < accept) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit read_before_write(int id, int port, longint accept, longint ret);
    if (writes[id].accept >= ret) return 1'b1;
    if (writes[id].port == port && writes[id].accept > accept) return 1'b1;
    return 1'b0;
  endfunction

  // Check one returned word against every outcome the rules allow
  function automatic void check_read(int port, read_t read, word_t data);
    int ids[$];
    if (history.exists(read.word)) ids = history[read.word];
    for (int i = 0; i < BYTES; i++) begin
      bit ok;
      bit any_before;
      logic [7:0] value;
      string seen;
      value = data[8*i+:8];
      ok = 1'b0;
      any_before = 1'b0;
      seen = "";
      foreach (ids[k]) begin
        int id;
        bit superseded;
        id = ids[k];
        if (!writes[id].mask[i]) continue;
        if (read_before_write(id, port, read.accept, cycle)) continue;
        if (!writes[id].abandoned && write_before_read(id, port, read.accept)) any_before = 1'b1;
        superseded = 1'b0;
        foreach (ids[j]) begin
          int later;
          later = ids[j];
          if (later == id || !writes[later].mask[i] || writes[later].abandoned) continue;
          if (write_before_write(id, later) && write_before_read(later, port, read.accept)) begin
            superseded = 1'b1;
          end
        end
        if (!superseded) begin
          seen = $sformatf("%s %02x", seen, writes[id].data[8*i+:8]);
          if (writes[id].data[8*i+:8] === value) ok = 1'b1;
        end
      end
      if (!any_before) ok = 1'b1;
      if (!ok) begin
        fail($sformatf(
             "port %0d word %0d byte %0d read %02x, allowed:%s (accepted %0d)",
             port,
             read.word,
             i,
             value,
             seen,
             read.accept
             ));
      end
    end
    reads_checked++;
  endfunction

  // Oldest acceptance among reads still in flight
  function automatic longint oldest_read();
    longint oldest;
    oldest = cycle;
    for (int p = 0; p < PORTS; p++) begin
      if (pend_read[p].size() != 0 && pend_read[p][0].accept < oldest) begin
        oldest = pend_read[p][0].accept;
      end
    end
    return oldest;
  endfunction

  // Drop records that no read in flight or to come can return
  function automatic void prune(int word);
    int ids[$];
    int keep[$];
    int drop[$];
    longint horizon;
    horizon = oldest_read();
    ids = history[word];
    foreach (ids[k]) begin
      int id;
      bit covered;
      id = ids[k];
      covered = (writes[id].confirm >= 0);
      for (int i = 0; i < BYTES && covered; i++) begin
        bit byte_covered;
        if (!writes[id].mask[i]) continue;
        byte_covered = 1'b0;
        foreach (ids[j]) begin
          int later;
          later = ids[j];
          if (later == id || !writes[later].mask[i] || writes[later].abandoned) continue;
          if (writes[later].confirm >= 0 && writes[later].confirm <= horizon && write_before_write(
                  id, later
              )) begin
            byte_covered = 1'b1;
          end
        end
        covered = byte_covered;
      end
      if (covered) begin
        drop.push_back(id);
      end else begin
        keep.push_back(id);
      end
    end
    foreach (drop[k]) writes.delete(drop[k]);
    history[word] = keep;
  endfunction

  function automatic void note_wait(int port, int wait_cycles, int queued_cycles);
    int c;
    c = port_class(port);
    if (wait_cycles > max_wait[c]) max_wait[c] = wait_cycles;
    if (wait_cycles > run_max_wait[c]) run_max_wait[c] = wait_cycles;
    if (wait_cycles < min_wait[c]) min_wait[c] = wait_cycles;
    wait_count[c]++;
    if (wait_cycles > class_bound(port)) begin
      fail($sformatf(
           "port %0d waited %0d cycles, over the bound %0d", port, wait_cycles, class_bound(port)));
    end
    // A DMA read ages from its acceptance, not from reaching the head
    if (measure_on && measure_min_wait[c] != 0 && is_dma_read(port)) begin
      if (queued_cycles < DMA_READ_AGE_LIMIT) begin
        fail($sformatf(
             "DMA read port %0d served %0d cycles after acceptance, ahead of a higher class",
             port,
             queued_cycles
             ));
      end
    end else if (measure_on && wait_cycles < measure_min_wait[c]) begin
      fail($sformatf(
           "port %0d of class %0d served after %0d cycles, ahead of a higher class",
           port,
           c,
           wait_cycles
           ));
    end
  endfunction

  // Give the oldest unresolved request of a kind its grant cycle
  function automatic void resolve(int port, bit read, longint grant);
    for (int k = 0; k < order[port].size(); k++) begin
      if (order[port][k].read == read && order[port][k].grant < 0) begin
        order[port][k].grant = grant;
        break;
      end
    end
  endfunction

  // Measure the head wait of every request whose grant and predecessor are
  // known. A request reaches the head when it is accepted or when the one
  // ahead of it is granted, whichever is later.
  function automatic void settle(int port);
    while (order[port].size() != 0 && order[port][0].grant >= 0) begin
      order_t done;
      longint head;
      done = order[port].pop_front();
      head = (done.accept + 1 > last_grant[port] + 1) ? done.accept + 1 : last_grant[port] + 1;
      if (done.read) note_wait(port, int'(done.grant - head), int'(done.grant - done.accept - 1));
      last_grant[port] = done.grant;
    end
  endfunction

  // Pick a word for the next request
  function automatic int pick_word(int port);
    case (addr_mode[port])
      ADDR_BANK: return word_in_bank(target[port], $urandom_range(BANK_WORDS - 1));
      default: begin
        if ($urandom_range(99) < hot_pct) return hot_words[$urandom_range(7)];
        return $urandom_range(WORDS - 1);
      end
    endcase
  endfunction

  function automatic mask_t pick_mask(int port);
    int choice;
    if ($urandom_range(99) >= partial_pct[port]) return '1;
    choice = $urandom_range(9);
    if (choice == 0) return '0;
    if (choice < 3) return mask_t'(32'hffff_ffff << $urandom_range(31));
    return mask_t'($urandom());
  endfunction

  function automatic word_t pick_data();
    word_t data;
    for (int i = 0; i < SPM_WORD_W / 32; i++) data[32*i+:32] = $urandom();
    return data;
  endfunction

  // Drop everything in flight at a reset
  function automatic void abandon_all();
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < pend_write_id[p].size(); k++) begin
        writes[pend_write_id[p][k]].abandoned = 1'b1;
        writes[pend_write_id[p][k]].confirm   = reset_time;
      end
      pend_write_id[p].delete();
      pend_write[p].delete();
      pend_read[p].delete();
      order[p].delete();
      last_grant[p] = -1;
    end
  endfunction

  function automatic bit is_second_a(int port);
    return port >= SPM_PORT_A_SECOND0 && port < SPM_PORT_B0;
  endfunction

  function automatic int outstanding(int port);
    return pend_read[port].size() + pend_write[port].size();
  endfunction

  // Sample responses and handshakes, then drive the next requests
  always @(posedge clk) begin
    cycle++;
    returned_words.delete();
    if (!rst_n) begin
      if (spm_port_ready != '0) fail("ready while in reset");
      for (int p = 0; p < PORTS; p++) begin
        if (spm_port_rsp[p].rvalid !== 1'b0 || spm_port_rsp[p].wdone !== '0) begin
          fail($sformatf("port %0d responds while in reset", p));
        end
      end
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        // Read data
        if (spm_port_rsp[p].rvalid === 1'b1) begin
          if (pend_read[p].size() == 0) begin
            fail($sformatf("port %0d returned a read it never made", p));
          end else begin
            read_t read;
            read = pend_read[p].pop_front();
            if (cycle - read.accept < READ_LATENCY) begin
              fail($sformatf("port %0d read returned after %0d cycles", p, cycle - read.accept));
            end
            if (exact_latency && cycle - read.accept != READ_LATENCY) begin
              fail($sformatf(
                   "port %0d read of word %0d met contention (%0d cycles)",
                   p,
                   read.word,
                   cycle - read.accept
                   ));
            end
            check_read(p, read, spm_port_rsp[p].rdata);
            if (expect_value.exists(read.word)) begin
              if (spm_port_rsp[p].rdata !== expect_value[read.word]) begin
                fail($sformatf("port %0d read an unexpected value of word %0d", p, read.word));
              end
            end
            resolve(p, 1'b1, cycle - GRANT_TO_RETURN);
            if (is_second_a(p)) begin
              if (returned_words.exists(read.word)) returned_words[read.word]++;
              else returned_words[read.word] = 1;
            end
          end
        end else if (spm_port_rsp[p].rvalid !== 1'b0) begin
          fail($sformatf("port %0d rvalid unknown", p));
        end

        // Write commits, counted in request order
        if ($isunknown(spm_port_rsp[p].wdone)) begin
          fail($sformatf("port %0d wdone unknown", p));
        end else if (int'(spm_port_rsp[p].wdone) > pend_write[p].size()) begin
          fail($sformatf(
               "port %0d counted %0d writes with %0d in flight",
               p,
               spm_port_rsp[p].wdone,
               pend_write[p].size()
               ));
        end else begin
          bit batch_partial;
          batch_partial = 1'b0;
          for (int k = 0; k < int'(spm_port_rsp[p].wdone); k++) begin
            pend_write_t pend;
            int id;
            pend = pend_write[p].pop_front();
            id   = pend_write_id[p].pop_front();
            if (cycle - pend.accept < (pend.partial ? PARTIAL_LATENCY : FULL_LATENCY)) begin
              fail($sformatf("port %0d write counted after %0d cycles", p, cycle - pend.accept));
            end
            writes[id].confirm = cycle;
            writes_confirmed++;
            // A full write counted with an earlier merge may have been
            // granted a cycle before this estimate; take the earlier cycle
            resolve(p, 1'b0, cycle - (pend.partial ? 4 : (batch_partial ? 3 : 2)));
            batch_partial |= pend.partial;
            prune(pend.word);
          end
        end
        settle(p);

        // Accepted requests
        if (port_spm_valid[p] && spm_port_ready[p]) begin
          int word;
          word = int'(port_spm_req[p].addr);
          if (port_spm_req[p].write) begin
            write_t record;
            pend_write_t pend;
            record.port = p;
            record.word = word;
            record.data = port_spm_req[p].data;
            record.mask = port_spm_req[p].mask;
            record.accept = cycle;
            record.confirm = -1;
            record.abandoned = 1'b0;
            writes[next_write_id] = record;
            history[word].push_back(next_write_id);
            pend_write_id[p].push_back(next_write_id);
            pend.word = word;
            pend.accept = cycle;
            pend.partial = (port_spm_req[p].mask != '1);
            pend_write[p].push_back(pend);
            order[p].push_back('{read: 1'b0, accept: cycle, grant: -1});
            next_write_id++;
          end else begin
            read_t read;
            read.word   = word;
            read.accept = cycle;
            pend_read[p].push_back(read);
            order[p].push_back('{read: 1'b1, accept: cycle, grant: -1});
          end
        end
      end
    end

    // Count reads of one word returned together on second A ports. A bank
    // returns one read a cycle, so every further one was joined.
    foreach (returned_words[word]) joined_reads += returned_words[word] - 1;

    // Next requests: hold a request until it is accepted
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        port_spm_valid[p] <= 1'b0;
      end else if (!port_spm_valid[p] || spm_port_ready[p]) begin
        if (stim_on && done_issuing[p] < issue_limit[p] && (max_out[p] == 0 || outstanding(
                p
            ) + int'(port_spm_valid[p]) < max_out[p]) && $urandom_range(
                99
            ) < rate[p]) begin
          dv_spm_req_t req;
          req.addr  = SPM_WADDR_W'(pick_word(p));
          req.write = ($urandom_range(99) < write_pct[p]);
          req.mask  = req.write ? pick_mask(p) : mask_t'($urandom());
          req.data  = pick_data();
          port_spm_req[p]   <= req;
          port_spm_valid[p] <= 1'b1;
          done_issuing[p]++;
        end else begin
          port_spm_valid[p] <= 1'b0;
        end
      end
    end
  end

  // Reset at any time, asserted between edges
  task automatic apply_reset(int cycles);
    @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    reset_time = cycle;
    abandon_all();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Present requests in the first cycle after reset
    for (int p = 0; p < PORTS; p += 7) begin
      port_spm_req[p] = '{
          addr: SPM_WADDR_W'(pick_word(p)),
          write: ($urandom_range(1) == 1),
          mask: pick_mask(p),
          data: pick_data()
      };
      port_spm_valid[p] = 1'b1;
    end
    @(posedge clk);
    #0.1;
    if (spm_port_ready != '1) fail("ports not ready in the second cycle after reset");
  endtask

  task automatic wait_idle(int limit);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit && quiet < 20; i++) begin
      @(posedge clk);
      quiet = (port_spm_valid == '0) ? quiet + 1 : 0;
      for (int p = 0; p < PORTS; p++) if (outstanding(p) != 0) quiet = 0;
    end
    if (quiet < 20) fail($sformatf("traffic did not drain within %0d cycles", limit));
  endtask

  function automatic void set_all(int port_rate, int writes_pct, int partials_pct, int out_limit,
                                  addr_mode_e mode);
    for (int p = 0; p < PORTS; p++) begin
      rate[p] = port_rate;
      write_pct[p] = writes_pct;
      partial_pct[p] = partials_pct;
      max_out[p] = out_limit;
      addr_mode[p] = mode;
      target[p] = 0;
      done_issuing[p] = 0;
      issue_limit[p] = 1 << 30;
    end
  endfunction

  // Stop the ports from the first given one up, let them drain while the
  // higher classes keep the bank busy, then stop the rest
  task automatic stop_lower(int first);
    for (int p = first; p < PORTS; p++) rate[p] = 0;
    repeat (400) @(posedge clk);
    for (int p = first; p < PORTS; p++) begin
      if (outstanding(p) != 0) fail($sformatf("port %0d still busy after its class stopped", p));
    end
    stim_on = 1'b0;
    wait_idle(5000);
  endtask

  function automatic void clear_waits();
    for (int c = 0; c < CLASSES; c++) begin
      max_wait[c]   = 0;
      min_wait[c]   = 1 << 30;
      wait_count[c] = 0;
    end
  endfunction

  function automatic void show_waits(string phase);
    $display(
        "[%0d] %s: waits operand max %0d (%0d reads), engine max %0d min %0d (%0d), dma max %0d min %0d (%0d)",
        cycle, phase, max_wait[CLASS_OPERAND], wait_count[CLASS_OPERAND], max_wait[CLASS_ENGINE],
        min_wait[CLASS_ENGINE], wait_count[CLASS_ENGINE], max_wait[CLASS_DMA], min_wait[CLASS_DMA],
        wait_count[CLASS_DMA]);
  endfunction

  // Merge disjoint partial writes of several ports into one word, then
  // read it back from other ports once every write is counted
  task automatic rmw_round(int word, int writers);
    mask_t masks[4];
    int shuffled[$];
    for (int p = 0; p < PORTS; p++) shuffled.push_back(p);
    shuffled.shuffle();
    masks = '{default: '0};
    for (int i = 0; i < BYTES; i++) masks[$urandom_range(writers-1)][i] = 1'b1;
    wait_idle(2000);
    @(negedge clk);
    for (int w = 0; w < writers; w++) begin
      port_spm_req[shuffled[w]] = '{
          addr: SPM_WADDR_W'(word),
          write: 1'b1,
          mask: masks[w],
          data: pick_data()
      };
      port_spm_valid[shuffled[w]] = 1'b1;
    end
    wait_idle(2000);
    @(negedge clk);
    for (int r = 0; r < 4; r++) begin
      port_spm_req[shuffled[writers+r]] = '{
          addr: SPM_WADDR_W'(word),
          write: 1'b0,
          mask: '0,
          data: '0
      };
      port_spm_valid[shuffled[writers+r]] = 1'b1;
    end
    wait_idle(2000);
  endtask

  // Read one word of every bank from different ports in one cycle; with the
  // address map right, no two meet in a bank
  task automatic bank_map_round();
    int shuffled[$];
    for (int p = 0; p < PORTS; p++) shuffled.push_back(p);
    shuffled.shuffle();
    wait_idle(2000);
    @(negedge clk);
    for (int b = 0; b < BANKS && b < PORTS; b++) begin
      port_spm_req[shuffled[b]] = '{
          addr: SPM_WADDR_W'(word_in_bank(b, $urandom_range(BANK_WORDS - 1))),
          write: 1'b0,
          mask: '0,
          data: '0
      };
      port_spm_valid[shuffled[b]] = 1'b1;
    end
    wait_idle(2000);
  endtask

  // Keep the words of the fill and collect the data of read-backs
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (readback_on && spm_port_rsp[p].rvalid === 1'b1 && readback_word[p].size() != 0) begin
          readback_data[readback_word[p].pop_front()] = spm_port_rsp[p].rdata;
        end
        if (port_spm_valid[p] && spm_port_ready[p]) begin
          if (image_on && port_spm_req[p].write) begin
            image[int'(port_spm_req[p].addr)] = port_spm_req[p].data;
          end
          if (readback_on && !port_spm_req[p].write) begin
            readback_word[p].push_back(int'(port_spm_req[p].addr));
          end
        end
      end
    end
  end

  // Read words back from every free port
  task automatic read_back(int words[$]);
    int next;
    readback_data.delete();
    readback_on = 1'b1;
    next = 0;
    while (next < words.size()) begin
      @(negedge clk);
      for (int p = 0; p < PORTS && next < words.size(); p++) begin
        if (!port_spm_valid[p]) begin
          port_spm_req[p]   = '{addr: SPM_WADDR_W'(words[next]), write: 1'b0, mask: '0, data: '0};
          port_spm_valid[p] = 1'b1;
          next++;
        end
      end
    end
    wait_idle(5000);
    readback_on = 1'b0;
    foreach (words[k]) begin
      if (!readback_data.exists(words[k])) fail($sformatf("word %0d never read back", words[k]));
    end
  endtask

  // Compare every word with the expected image
  task automatic check_all_words();
    int words[$];
    int changed;
    for (int w = 0; w < WORDS; w++) words.push_back(w);
    read_back(words);
    changed = 0;
    foreach (words[k]) begin
      if (readback_data.exists(k) && readback_data[k] !== image[k]) begin
        changed++;
        if (changed <= 8) fail($sformatf("word %0d changed with no write to it", k));
      end
    end
    $display("[%0d] read back all %0d words, %0d changed", cycle, WORDS, changed);
  endtask

  // Present full and partial writes to distinct words on distinct ports,
  // assert reset between two edges while they are in flight, and read the
  // words back. Each word must hold its old or its new value whole.
  task automatic cut_round();
    int ports[$];
    int words[$];
    int count;
    cut_write_t cut[$];
    wait_idle(2000);
    for (int p = 0; p < PORTS; p++) ports.push_back(p);
    ports.shuffle();
    count = $urandom_range(4, (3 * BANKS < PORTS) ? 3 * BANKS : PORTS);
    while (words.size() < count) begin
      int word;
      word = $urandom_range(WORDS - 1);
      if (!(word inside {words})) words.push_back(word);
    end

    // Present the writes
    @(negedge clk);
    for (int i = 0; i < count; i++) begin
      cut_write_t write;
      mask_t mask;
      word_t data;
      mask = ($urandom_range(1) == 1) ? '1 : mask_t'($urandom());
      data = pick_data();
      write.word = words[i];
      write.old_word = image[words[i]];
      for (int b = 0; b < BYTES; b++) begin
        write.new_word[8*b+:8] = mask[b] ? data[8*b+:8] : write.old_word[8*b+:8];
      end
      write.partial = (mask != '1);
      cut.push_back(write);
      port_spm_req[ports[i]] = '{
          addr: SPM_WADDR_W'(words[i]),
          write: 1'b1,
          mask: mask,
          data: data
      };
      port_spm_valid[ports[i]] = 1'b1;
    end

    // Assert reset 0.1 to 1.9 ns after a rising edge
    @(posedge clk);
    repeat ($urandom_range(0, 8)) @(posedge clk);
    #(0.1 * $urandom_range(1, 19));
    rst_n = 1'b0;
    reset_time = cycle;
    abandon_all();
    repeat ($urandom_range(1, 4)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Judge each word
    read_back(words);
    foreach (cut[k]) begin
      word_t data;
      data = readback_data.exists(cut[k].word) ? readback_data[cut[k].word] : 'x;
      if (data === cut[k].new_word) begin
        cut_whole[cut[k].partial]++;
      end else if (data === cut[k].old_word) begin
        cut_none[cut[k].partial]++;
      end else begin
        fail($sformatf(
             "word %0d cut by reset holds neither its old nor its new value (%s write)",
             cut[k].word,
             cut[k].partial ? "partial" : "full"
             ));
      end
      image[cut[k].word] = data;
    end
  endtask

  task automatic cut_phase(int rounds);
    $display("[%0d] phase writes cut by reset, %0d rounds", cycle, rounds);
    for (int round = 0; round < rounds; round++) begin
      cut_round();
      if (round % 50 == 49) check_all_words();
    end
    check_all_words();
    $display(
        "[%0d] cut writes: full %0d whole and %0d not at all, partial %0d whole and %0d not at all",
        cycle, cut_whole[0], cut_none[0], cut_whole[1], cut_none[1]);
    if (cut_whole[0] == 0 || cut_none[0] == 0 || cut_whole[1] == 0 || cut_none[1] == 0) begin
      fail("the cuts did not reach both outcomes of full and partial writes");
    end
  endtask

  // Bank of a word, from the address map
  function automatic int bank_of(int word);
    int low;
    int high;
    low  = word % BANKS;
    high = (word / BANKS) % BANKS;
    return low ^ high ^ ((high % 2) * (BANKS / 2));
  endfunction

  // Write one word from a port that does not join, and wait until it is counted
  task automatic write_word(int word, word_t data, mask_t mask);
    int writer;
    writer = $urandom_range(SPM_PORT_B0, SPM_PORT_DMA_RD0 + 1);
    wait_idle(2000);
    @(negedge clk);
    port_spm_req[writer]   = '{addr: SPM_WADDR_W'(word), write: 1'b1, mask: mask, data: data};
    port_spm_valid[writer] = 1'b1;
    wait_idle(2000);
    for (int i = 0; i < BYTES; i++) begin
      if (mask[i]) expect_value[word][8*i+:8] = data[8*i+:8];
    end
  endtask

  // Read a word and then a second word on each of the given second A ports,
  // each port starting up to stagger cycles late. With contention the first
  // A ports read other words of the first word's bank meanwhile.
  task automatic join_reads(int readers[$], int word, int other, int stagger, bit contended);
    int start [PORTS];
    int issued[PORTS];
    int left;
    foreach (readers[r]) begin
      start[readers[r]]  = $urandom_range(stagger);
      issued[readers[r]] = 0;
    end
    if (contended) begin
      set_all(0, 0, 0, 2, ADDR_BANK);
      for (int p = 0; p < SPM_PORT_A_SECOND0; p++) begin
        rate[p]   = 100;
        target[p] = bank_of(word);
      end
      stim_on = 1'b1;
    end

    // Present each port's two reads in turn, holding each until accepted
    left = 2 * readers.size();
    for (int t = 0; left > 0 && t < 1000; t++) begin
      @(negedge clk);
      foreach (readers[r]) begin
        int p;
        p = readers[r];
        if (t >= start[p] && issued[p] < 2 && !port_spm_valid[p]) begin
          port_spm_req[p] = '{
              addr: SPM_WADDR_W'(issued[p] == 0 ? word : other),
              write: 1'b0,
              mask: '0,
              data: '0
          };
          port_spm_valid[p] = 1'b1;
          issued[p]++;
          left--;
        end
      end
    end
    if (left != 0) fail("joined reads were not all presented");
    stim_on = 1'b0;
    wait_idle(5000);
  endtask

  // One round: write both words, read them on several second A ports, write
  // the first word again and read it once more
  task automatic join_round(int readers_count, int stagger, bit contended);
    int shuffled[$];
    int readers [$];
    int word;
    int other;
    int joins;
    bit exact;
    for (int p = SPM_PORT_A_SECOND0; p < SPM_PORT_B0; p++) shuffled.push_back(p);
    shuffled.shuffle();
    for (int r = 0; r < readers_count; r++) readers.push_back(shuffled[r]);
    word = $urandom_range(WORDS - 1);
    for (int tries = 0; tries < 1000; tries++) begin
      bit same_bank;
      other = $urandom_range(WORDS - 1);
      same_bank = (bank_of(other) == bank_of(word));
      if (other != word && same_bank == contended) break;
    end

    // Without contention only reads of one word meet in a bank, so every
    // read must return in the fewest cycles
    exact = !contended;
    write_word(word, pick_data(), '1);
    write_word(other, pick_data(), '1);
    joins = joined_reads;
    exact_latency = exact;
    join_reads(readers, word, other, stagger, contended);
    exact_latency = 1'b0;
    joins = joined_reads - joins;
    if (exact && stagger == 0 && joins != 2 * (readers_count - 1)) begin
      fail($sformatf("reads at once on %0d ports joined %0d times", readers_count, joins));
    end

    write_word(word, pick_data(), contended ? mask_t'($urandom()) : '1);
    exact_latency = exact;
    join_reads(readers, word, other, stagger, contended);
    exact_latency = 1'b0;
    expect_value.delete();
  endtask

  initial begin
    int phase_cycles;
    int cut_rounds;
    int join_rounds;
    cycle = 0;
    errors = 0;
    joined_reads = 0;
    next_write_id = 0;
    reads_checked = 0;
    writes_confirmed = 0;
    stim_on = 1'b0;
    measure_on = 1'b0;
    exact_latency = 1'b0;
    hot_pct = 0;
    reset_time = 0;
    image_on = 1'b0;
    readback_on = 1'b0;
    cut_whole = '{default: 0};
    cut_none = '{default: 0};
    for (int c = 0; c < CLASSES; c++) begin
      measure_min_wait[c] = 0;
      run_max_wait[c] = 0;
    end
    for (int p = 0; p < PORTS; p++) begin
      last_grant[p] = -1;
      port_spm_valid[p] = 1'b0;
      port_spm_req[p] = '0;
    end
    clear_waits();
    set_all(0, 0, 0, 0, ADDR_ANY);
    if (!$value$plusargs("cycles=%d", phase_cycles)) phase_cycles = 4000;
    for (int i = 0; i < 8; i++) hot_words[i] = $urandom_range(WORDS - 1);
    $display("spm testbench: %0d banks of %0d words, %0d cycles a phase", BANKS, BANK_WORDS,
             phase_cycles);

    // Power-up reset with a request waiting for its end. Drop rst_n after
    // time 0 so that the random start state sees a falling edge.
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    port_spm_req[0] = '{
        addr: SPM_WADDR_W'(hot_words[0]),
        write: 1'b1,
        mask: '1,
        data: pick_data()
    };
    port_spm_valid[0] = 1'b1;
    @(posedge clk);
    #0.1;
    if (spm_port_ready != '1) fail("ports not ready in the first cycle after reset");
    wait_idle(200);

    // Fill every word with full writes
    $display("[%0d] phase fill", cycle);
    image_on = 1'b1;
    begin
      int next_word;
      next_word = 0;
      while (next_word < WORDS) begin
        @(negedge clk);
        for (int p = 0; p < PORTS && next_word < WORDS; p++) begin
          if (!port_spm_valid[p]) begin
            port_spm_req[p] = '{
                addr: SPM_WADDR_W'(next_word),
                write: 1'b1,
                mask: '1,
                data: pick_data()
            };
            port_spm_valid[p] = 1'b1;
            next_word++;
          end
        end
      end
    end
    wait_idle(5000);
    $display("[%0d] fill done, %0d writes counted", cycle, writes_confirmed);
    image_on = 1'b0;

    // Writes cut by reset alone, when asked for
    if ($value$plusargs("cut_rounds=%d", cut_rounds)) begin
      cut_phase(cut_rounds);
      $display("[%0d] end: %0d reads checked, %0d writes counted, %0d errors", cycle,
               reads_checked, writes_confirmed, errors);
      if (errors == 0 && reads_checked > 0) begin
        $display("spm testbench PASSED");
      end else begin
        $error("spm testbench FAILED");
      end
      $finish;
    end

    // Joined reads on the second A ports, alone with +join_rounds
    if ($value$plusargs("join_rounds=%d", join_rounds)) begin
      int contended_joins;
      $display("[%0d] phase joined reads", cycle);
      for (int round = 0; round < join_rounds; round++) begin
        join_round(2 + $urandom_range(14), 0, 1'b0);
      end
      join_round(SPM_PORT_B0 - SPM_PORT_A_SECOND0, 0, 1'b0);
      for (int round = 0; round < join_rounds; round++) begin
        join_round(2 + $urandom_range(14), $urandom_range(1, 4), 1'b0);
      end
      contended_joins = joined_reads;
      for (int round = 0; round < join_rounds; round++) begin
        join_round(2 + $urandom_range(14), $urandom_range(4), 1'b1);
      end
      contended_joins = joined_reads - contended_joins;
      $display("[%0d] joined reads: %0d, %0d of them under contention", cycle, joined_reads,
               contended_joins);
      if (contended_joins == 0) fail("no read joined under contention");
      $display("[%0d] end: %0d reads checked, %0d writes counted, %0d errors", cycle,
               reads_checked, writes_confirmed, errors);
      if (errors == 0 && reads_checked > 0) begin
        $display("spm testbench PASSED");
      end else begin
        $error("spm testbench FAILED");
      end
      $finish;
    end

    // Random traffic on every port
    $display("[%0d] phase random", cycle);
    set_all(60, 50, 40, 0, ADDR_ANY);
    for (int p = 0; p < PORTS; p++) rate[p] = $urandom_range(10, 100);
    hot_pct = 30;
    clear_waits();
    stim_on = 1'b1;
    repeat (phase_cycles) @(posedge clk);
    show_waits("random");

    // Reset in the middle of traffic, then keep going
    $display("[%0d] phase reset under traffic", cycle);
    for (int r = 0; r < 3; r++) begin
      repeat ($urandom_range(50, 400)) @(posedge clk);
      apply_reset($urandom_range(1, 6));
    end
    repeat (phase_cycles / 2) @(posedge clk);
    stim_on = 1'b0;
    wait_idle(5000);
    show_waits("random and reset");

    // Class priority: operand lanes hold one bank busy
    $display("[%0d] phase class priority", cycle);
    set_all(100, 0, 0, 1, ADDR_BANK);
    clear_waits();
    measure_on = 1'b1;
    measure_min_wait[CLASS_ENGINE] = AGE_LIMIT;
    measure_min_wait[CLASS_DMA] = AGE_LIMIT;
    for (int p = 0; p < PORTS; p++) begin
      if (port_class(p) != CLASS_OPERAND) rate[p] = 0;
    end
    rate[SPM_PORT_RELOAD]  = 100;
    rate[SPM_PORT_DMA_RD0] = 100;
    for (int p = 0; p < SPM_PORT_RELOAD; p++) max_out[p] = 2;
    stim_on = 1'b1;
    repeat (phase_cycles / 2) @(posedge clk);
    stop_lower(SPM_PORT_RELOAD);
    show_waits("operand lanes against one engine and one DMA port");
    if (wait_count[CLASS_ENGINE] == 0 || wait_count[CLASS_DMA] == 0) begin
      fail("class priority phase served no engine or DMA read");
    end

    // Class priority: engine ports against DMA ports
    set_all(100, 0, 0, 4, ADDR_BANK);
    clear_waits();
    measure_min_wait[CLASS_ENGINE] = 0;
    measure_min_wait[CLASS_DMA] = AGE_LIMIT;
    for (int p = 0; p < SPM_PORT_RELOAD; p++) rate[p] = 0;
    for (int p = 0; p < PORTS; p++) target[p] = BANKS - 1;
    stim_on = 1'b1;
    repeat (phase_cycles / 2) @(posedge clk);
    stop_lower(SPM_PORT_DMA_RD0);
    show_waits("engine ports against DMA ports");
    measure_on = 1'b0;
    if (wait_count[CLASS_DMA] == 0) fail("class priority phase served no DMA read");

    // Bounded wait: every port on one bank, half of them merging
    $display("[%0d] phase bounded wait", cycle);
    set_all(100, 0, 0, 0, ADDR_BANK);
    clear_waits();
    for (int p = 0; p < PORTS; p++) begin
      if (p % 2 == 1 && p >= SPM_PORT_RELOAD) begin
        write_pct[p]   = 100;
        partial_pct[p] = 100;
      end
      if (p < SPM_PORT_RELOAD && p % 3 == 0) begin
        write_pct[p]   = 100;
        partial_pct[p] = 100;
      end
    end
    stim_on = 1'b1;
    repeat (phase_cycles) @(posedge clk);
    stim_on = 1'b0;
    wait_idle(10000);
    show_waits("bounded wait");

    // Address map: one read per bank meets no contention
    $display("[%0d] phase bank map", cycle);
    exact_latency = 1'b1;
    for (int round = 0; round < 50; round++) bank_map_round();
    exact_latency = 1'b0;

    // Partial writes of several ports to one word, read back by others
    $display("[%0d] phase read-modify-write hazards", cycle);
    for (int round = 0; round < 40; round++) begin
      rmw_round(hot_words[round%8], 1 + (round % 4));
    end

    // Mixed random traffic on few words
    set_all(80, 60, 70, 0, ADDR_ANY);
    hot_pct = 90;
    stim_on = 1'b1;
    repeat (phase_cycles) @(posedge clk);
    stim_on = 1'b0;
    wait_idle(5000);

    $display("[%0d] end: %0d reads checked, %0d writes counted, %0d errors, %0d reads joined",
             cycle, reads_checked, writes_confirmed, errors, joined_reads);
    $display(
        "longest head wait of a read: operand %0d (bound %0d), engine %0d, dma %0d (bound %0d)",
        run_max_wait[CLASS_OPERAND], OPERAND_BOUND, run_max_wait[CLASS_ENGINE],
        run_max_wait[CLASS_DMA], LOWER_BOUND);
    if (errors == 0 && reads_checked > 0 && writes_confirmed > 0) begin
      $display("spm testbench PASSED");
    end else begin
      $error("spm testbench FAILED");
    end
    $finish;
  end

endmodule

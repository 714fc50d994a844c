  // RING STATE
  // Software keeps its own copy of each ring. The monitor follows the block's
  // reads and writes of host memory separately and checks them against it.
  logic [63:0] cmd_base[PARTS];
  logic [63:0] cpl_base[PARTS];
  int unsigned cmd_size[PARTS];
  int unsigned cpl_size[PARTS];
  bit ring_on[PARTS];
  int unsigned sw_cmd_prod[PARTS];
  int unsigned sw_cmd_cons[PARTS];  // last CMD_CONS read
  int unsigned sw_cpl_cons[PARTS];
  bit sw_phase[PARTS];
  bit hold_cpl[PARTS];  // software stops reading completions
  int unsigned cpl_cons_written[PARTS];
  int unsigned hw_cpl_index[PARTS];
  bit hw_phase[PARTS];
  hem_ref_cmd unread[PARTS][$];  // completed, not yet read by software
  int unsigned epoch = 0;
  int unsigned poll_interval = 16;
  bit trace_host = 1'b0;  // +TRACE_HOST prints ring traffic
  logic [31:0] index_upper = '0;  // ORed into bits 31:16 of doorbell and CPL_CONS writes

  // Commands wait in a software queue per partition. A producer thread per
  // partition writes them into the ring as it has room and rings the
  // doorbell where the caller asked for it.
  typedef struct {
    bit       command;  // else a doorbell only
    hem_cmd_t cmd;
    bit       ring;
  } sw_item_t;

  sw_item_t sw_queue[PARTS][$];
  longint unsigned sw_pushes = 0;  // wakes the producers

  // Measurements
  int cpl_latency[PARTS][$];  // doorbell to completion stored
  int engine_latency[PARTS][$];  // command data read to completion stored
  int insert_latency[$];  // inserts read whole, doorbell to completion
  int insert_engine[$];  // inserts read whole, data read to completion
  int delete_latency[$];
  int delete_engine[$];
  int insert_by_family[2][$];  // insert_latency per family
  int delete_by_family[2][$];
  int unsigned status_count[16];
  int last_status[PARTS];  // of the latest completion stored
  int unsigned stored_count[PARTS];  // completions stored since the ring was set up
  longint unsigned done_cycles[PARTS][$];  // cycle of every completion stored
  longint unsigned completions_seen = 0;
  logic [63:0] last_read_error_addr;
  longint unsigned read_errors_seen = 0;
  longint unsigned write_errors_seen = 0;

  function automatic int unsigned preg(int unsigned partition, int unsigned offset);
    return PART_BASE + PART_STRIDE * partition + offset;
  endfunction

  // REGISTER ACCESS
  // One thread drives the register port. Callers queue an access and wait
  // until it is done, so accesses from parallel threads keep their order.
  // The thread also checks read data against an expected value. Accesses
  // queued before a reset are dropped, and one cut short by it is not an
  // error.
  typedef struct {
    int unsigned epoch;
    bit          write;
    int unsigned addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [31:0] expect_mask;  // read check, none when 0
    string       name;
  } reg_op_t;

  reg_op_t                reg_ops         [$];
  longint unsigned        reg_issued = 0;
  longint unsigned        reg_done = 0;
  logic            [31:0] reg_last_data;
  longint unsigned        reg_last_accept;

  initial begin
    reg_op_t op;
    logic [31:0] data;
    bit ok;
    forever begin
      while (reg_ops.size() == 0) @(reg_issued);
      op   = reg_ops.pop_front();
      data = '0;
      ok   = 1'b0;
      if (op.epoch == epoch) begin
        u_axil.access(op.write, 16'(op.addr), op.data, op.strb, data, ok);
        if (!ok && op.epoch == epoch && rst_n) begin
          fail($sformatf("register %s 0x%03h failed", op.write ? "write" : "read", op.addr));
        end else if (ok && op.expect_mask != 0) begin
          if ((data & op.expect_mask) != (op.data & op.expect_mask)) begin
            fail($sformatf(
                 "%s (0x%03h) reads 0x%08h, expected 0x%08h under mask 0x%08h",
                 op.name,
                 op.addr,
                 data,
                 op.data,
                 op.expect_mask
                 ));
          end else begin
            pass();
          end
        end
      end
      reg_last_data   = data;
      reg_last_accept = u_axil.last_accept_cycle;
      reg_done++;
    end
  end

  task automatic reg_access(bit write, int unsigned addr, logic [31:0] wdata, logic [3:0] strb,
                            logic [31:0] expect_mask, string name);
    longint unsigned id = reg_issued;
    reg_issued++;
    reg_ops.push_back('{epoch: epoch, write: write, addr: addr, data: wdata, strb: strb,
                      expect_mask: expect_mask, name: name});
    wait (reg_done > id);
  endtask

  // Results are read straight after the wait, before another access ends.
  task automatic reg_write(int unsigned addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    reg_access(1'b1, addr, data, strb, '0, "");
  endtask

  task automatic reg_read(int unsigned addr, output logic [31:0] data);
    reg_access(1'b0, addr, '0, 4'hF, '0, "");
    data = reg_last_data;
  endtask

  task automatic reg_expect(int unsigned addr, logic [31:0] value, logic [31:0] mask, string name);
    reg_access(1'b0, addr, value, 4'hF, mask, name);
  endtask

  // RING SETUP
  task automatic ring_setup(int unsigned p, int unsigned cmd_log2, int unsigned cpl_log2,
                            int unsigned weight = 1);
    reg_write(preg(p, P_CTRL), 32'h0);
    cmd_base[p] = CMD_REGION + RING_STRIDE * p;
    cpl_base[p] = CPL_REGION + RING_STRIDE * p;
    cmd_size[p] = 1 << cmd_log2;
    cpl_size[p] = 1 << cpl_log2;
    u_mem.fill(cpl_base[p], 16 * cpl_size[p], '0);
    u_mem.fill(cmd_base[p], 32 * cmd_size[p], '1);
    reg_write(preg(p, P_CMD_BASE_LO), cmd_base[p][31:0]);
    reg_write(preg(p, P_CMD_BASE_HI), cmd_base[p][63:32]);
    reg_write(preg(p, P_CMD_SIZE), cmd_log2);
    reg_write(preg(p, P_CPL_BASE_LO), cpl_base[p][31:0]);
    reg_write(preg(p, P_CPL_BASE_HI), cpl_base[p][63:32]);
    reg_write(preg(p, P_CPL_SIZE), cpl_log2);
    reg_write(preg(p, P_CMD_PROD), 0);
    reg_write(preg(p, P_CPL_CONS), 0);
    reg_write(preg(p, P_WEIGHT), weight);
    sw_cmd_prod[p] = 0;
    sw_cmd_cons[p] = 0;
    sw_cpl_cons[p] = 0;
    sw_phase[p] = 1'b1;
    cpl_cons_written[p] = 0;
    hw_cpl_index[p] = 0;
    hw_phase[p] = 1'b1;
    stored_count[p] = 0;
    ring_on[p] = 1'b1;
    reg_write(preg(p, P_CTRL), CTRL_ENABLE);
  endtask

  function automatic void rings_clear();
    for (int p = 0; p < PARTS; p++) begin
      sw_queue[p].delete();
      submitted[p].delete();
      unread[p].delete();
      ring_on[p]  = 1'b0;
      hold_cpl[p] = 1'b0;
      done_cycles[p].delete();
    end
    reads_clear();
  endfunction

  // COMMANDS
  task automatic wait_room(int unsigned p);
    longint unsigned start = cyc;
    logic [31:0] cons;
    // The consumer index is read again before the doorbell is rung early,
    // because a stale copy would ring for part of a batch.
    while ((sw_cmd_prod[p] + 1) % cmd_size[p] == sw_cmd_cons[p]) begin
      reg_read(preg(p, P_CMD_CONS), cons);
      sw_cmd_cons[p] = int'(cons[15:0]);
      if (sw_cmd_cons[p] >= cmd_size[p]) begin
        fail($sformatf(
             "partition %0d: CMD_CONS reads %0d in a ring of %0d entries",
             p,
             sw_cmd_cons[p],
             cmd_size[p]
             ));
        sw_cmd_cons[p] = sw_cmd_cons[p] % cmd_size[p];
      end
      if (trace_host) note($sformatf("partition %0d: CMD_CONS reads %0d", p, sw_cmd_cons[p]));
      if ((sw_cmd_prod[p] + 1) % cmd_size[p] != sw_cmd_cons[p]) break;
      if (submitted[p].size() != 0 && !submitted[p][$].rung) ring_doorbell(p);
      repeat (20) @(posedge clk);
      kick();
      if (cyc - start > 200000) finish_fail($sformatf("partition %0d command ring stays full", p));
    end
  endtask

  task automatic ring_doorbell(int unsigned p);
    longint unsigned accept_cycle;
    reg_write(preg(p, P_CMD_PROD), index_upper | sw_cmd_prod[p]);
    accept_cycle = reg_last_accept;
    for (int i = 0; i < submitted[p].size(); i++) begin
      if (!submitted[p][i].rung) begin
        submitted[p][i].rung = 1'b1;
        submitted[p][i].doorbell_cycle = accept_cycle;
      end
    end
  endtask

  task automatic producer(int unsigned p, int unsigned my_epoch);
    sw_item_t item;
    hem_ref_cmd record;
    logic [63:0] addr;
    forever begin
      while (sw_queue[p].size() == 0 && epoch == my_epoch) @(sw_pushes or epoch);
      if (epoch != my_epoch) return;
      item = sw_queue[p][0];
      if (item.command) begin
        wait_room(p);
        if (epoch != my_epoch) return;
        addr = cmd_base[p] + 64'(32 * sw_cmd_prod[p]);
        u_mem.poke(addr, item.cmd[127:0]);
        u_mem.poke(addr + 16, item.cmd[255:128]);
        record = new(sw_cmd_prod[p], item.cmd);
        if (trace_host) begin
          note($sformatf(
               "partition %0d: command 0x%016h written at %0d", p, item.cmd.cookie, sw_cmd_prod[p]
               ));
        end
        submitted[p].push_back(record);
        sw_cmd_prod[p] = (sw_cmd_prod[p] + 1) % cmd_size[p];
      end
      if (item.ring || !item.command) ring_doorbell(p);
      if (epoch != my_epoch) return;
      void'(sw_queue[p].pop_front());
    end
  endtask

  function automatic void submit(int unsigned p, hem_cmd_t cmd, bit ring = 1'b1);
    sw_queue[p].push_back('{command: 1'b1, cmd: cmd, ring: ring});
    sw_pushes++;
  endfunction

  function automatic void doorbell(int unsigned p);
    sw_queue[p].push_back('{command: 1'b0, cmd: '0, ring: 1'b1});
    sw_pushes++;
  endfunction

  function automatic void ins(int unsigned p, int unsigned vrf, logic family,
                              logic [KEY_W-1:0] prefix, int unsigned len, logic [NH_W-1:0] next_hop,
                              bit ring = 1'b1);
    submit(p, gen.make_cmd(OP_INSERT, family, vrf, prefix, len, next_hop), ring);
  endfunction

  function automatic void del(int unsigned p, int unsigned vrf, logic family,
                              logic [KEY_W-1:0] prefix, int unsigned len, bit ring = 1'b1);
    submit(p, gen.make_cmd(OP_DELETE, family, vrf, prefix, len, 20'h0), ring);
  endfunction

  function automatic int unsigned outstanding(int unsigned p);
    return sw_queue[p].size() + submitted[p].size() + unread[p].size();
  endfunction

  function automatic bit commands_idle();
    for (int p = 0; p < PARTS; p++) if (outstanding(p) != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Returns once every command has completed and its write waves have
  // passed the memories, so that a test may read or plant words directly.
  task automatic wait_commands(int unsigned timeout = 200000);
    longint unsigned start = cyc;
    while (!commands_idle()) begin
      @(posedge clk);
      if (cyc - start > timeout) begin
        for (int p = 0; p < PARTS; p++) begin
          if (submitted[p].size() != 0) begin
            note($sformatf(
                 "partition %0d: %0d commands without completion, first %s",
                 p,
                 submitted[p].size(),
                 cmd_str(
                     submitted[p][0].cmd
                 )
                 ));
          end
        end
        finish_fail($sformatf("commands not completed after %0d cycles", timeout));
      end
    end
    settle_waves();
  endtask

  task automatic wait_partition(int unsigned p, int unsigned timeout = 200000);
    longint unsigned start = cyc;
    while (outstanding(
        p
    ) != 0) begin
      @(posedge clk);
      if (cyc - start > timeout) begin
        finish_fail($sformatf("partition %0d: commands not completed after %0d cycles", p, timeout
                    ));
      end
    end
  endtask

  // Waits until every command of the partition has its completion stored,
  // read by software or not.
  task automatic wait_stored(int unsigned p, int unsigned timeout = 200000);
    longint unsigned start = cyc;
    while (sw_queue[p].size() != 0 || submitted[p].size() != 0) begin
      @(posedge clk);
      if (cyc - start > timeout) begin
        finish_fail($sformatf("partition %0d: completion not stored after %0d cycles", p, timeout));
      end
    end
  endtask

  // COMPLETION POLLING
  // Software reads completions by phase bit, checks them against what the
  // monitor saw written, and hands the entries back with CPL_CONS.
  task automatic cpl_poller(int unsigned p, int unsigned my_epoch);
    forever begin
      int unsigned taken = 0;
      repeat (poll_interval) @(posedge clk);
      if (epoch != my_epoch) return;
      if (!ring_on[p] || hold_cpl[p]) continue;
      forever begin
        logic [127:0] entry = u_mem.peek(cpl_base[p] + 64'(16 * sw_cpl_cons[p]));
        hem_cpl_t cpl = hem_cpl_t'(entry);
        if (cpl.phase != sw_phase[p]) break;
        if (unread[p].size() == 0) begin
          fail($sformatf(
               "partition %0d: software finds a completion at %0d the block never wrote",
               p,
               sw_cpl_cons[p]
               ));
          break;
        end else begin
          hem_ref_cmd record = unread[p].pop_front();
          if (cpl.cookie != record.cmd.cookie || int'(cpl.status) != record.status) begin
            fail($sformatf(
                 "partition %0d: software reads cookie 0x%016h status %0d at %0d, %s",
                 p,
                 cpl.cookie,
                 cpl.status,
                 sw_cpl_cons[p],
                 "which differs from the write seen"
                 ));
          end
        end
        sw_cpl_cons[p] = (sw_cpl_cons[p] + 1) % cpl_size[p];
        if (sw_cpl_cons[p] == 0) sw_phase[p] = !sw_phase[p];
        taken++;
      end
      if (taken != 0) begin
        cpl_cons_written[p] = sw_cpl_cons[p];
        reg_write(preg(p, P_CPL_CONS), index_upper | sw_cpl_cons[p]);
      end
    end
  endtask

  // Each partition's producer and poller run in processes of their own,
  // started for the current epoch and ended by the next reset.
  int unsigned software_epoch = '1;

  for (genvar g = 0; g < PARTS; g++) begin : g_software
    initial
      forever begin
        wait (software_epoch == epoch);
        producer(g, epoch);
      end

    initial
      forever begin
        wait (software_epoch == epoch);
        cpl_poller(g, epoch);
      end
  end

  function automatic void start_pollers();
    software_epoch = epoch;
  endfunction

  // HOST MEMORY MONITOR
  function automatic int cmd_ring_of(logic [63:0] addr);
    for (int p = 0; p < PARTS; p++) begin
      if (ring_on[p] && addr >= cmd_base[p] && addr < cmd_base[p] + 64'(32 * cmd_size[p])) return p;
    end
    return -1;
  endfunction

  function automatic int cpl_ring_of(logic [63:0] addr);
    for (int p = 0; p < PARTS; p++) begin
      if (ring_on[p] && addr >= cpl_base[p] && addr < cpl_base[p] + 64'(16 * cpl_size[p])) return p;
    end
    return -1;
  endfunction

  // Commands of a VRF and family that have been fetched and not completed.
  function automatic void collect_pending(int unsigned vrf, logic family, ref hem_cmd_t pending[$]);
    for (int p = 0; p < PARTS; p++) begin
      for (int i = 0; i < submitted[p].size(); i++) begin
        hem_ref_cmd record = submitted[p][i];
        if (record.fetched && record.cmd.vrf == vrf && record.cmd.family == family &&
            model.may_change(
                p, record.cmd
            )) begin
          pending.push_back(record.cmd);
        end
      end
    end
  endfunction

  // Reads in flight per AXI ID. Every partition fetches under an ID of its
  // own, so reads open at once under one ID all belong to one ring.
  typedef struct {
    int unsigned first;  // first command index
    int unsigned beats;
    int unsigned id;
    longint unsigned cycle;
  } fetch_t;

  // The check is on where a test asks for it, and fails a test once.
  bit id_check_on = 1'b0;
  int unsigned id_shared = 0;  // reads under an ID open for another partition
  int unsigned id_open[int unsigned];
  int id_partition[int unsigned];
  fetch_t fetches[PARTS][$];  // read addresses seen, in order

  function automatic void reads_clear();
    id_open.delete();
    id_partition.delete();
    for (int p = 0; p < PARTS; p++) fetches[p].delete();
  endfunction

  function automatic void on_read_id(mem_event_t ev, int p);
    if (ev.kind == EV_READ_ADDR) begin
      if (id_open.exists(ev.id) && id_open[ev.id] != 0 && id_partition[ev.id] != p) begin
        if (id_check_on && id_shared == 0) begin
          fail($sformatf(
               "partition %0d reads under AXI ID %0d while partition %0d has a read open under it",
               p,
               ev.id,
               id_partition[ev.id]
               ));
        end
        id_shared++;
      end
      if (!id_open.exists(ev.id)) id_open[ev.id] = 0;
      id_open[ev.id]++;
      id_partition[ev.id] = p;
      fetches[p].push_back('{first: int'((ev.addr - cmd_base[p]) >> 5), beats: ev.beats,
                           id: ev.id, cycle: ev.cycle});
    end else if (id_open.exists(ev.id) && id_open[ev.id] != 0) begin
      id_open[ev.id]--;
    end
  endfunction

  function automatic void on_read(mem_event_t ev);
    int p = cmd_ring_of(ev.addr);
    int unsigned first;
    int unsigned last;
    logic [63:0] error_addr;
    if (p < 0) begin
      fail($sformatf("read of 0x%016h outside every enabled command ring", ev.addr));
      return;
    end
    if (ev.addr + 64'(16 * ev.beats) > cmd_base[p] + 64'(32 * cmd_size[p])) begin
      fail(
          $sformatf(
          "partition %0d: read at 0x%016h of %0d beats runs past the ring end", p, ev.addr, ev.beats
          ));
    end
    first = int'((ev.addr - cmd_base[p]) >> 5);
    last  = int'((ev.addr + 64'(16 * ev.beats) - 1 - cmd_base[p]) >> 5);
    if (trace_host) begin
      note($sformatf(
           "partition %0d: %s of entries %0d to %0d, response %0d",
           p,
           (ev.kind == EV_READ_ADDR) ? "read address" : "read data",
           first,
           last,
           ev.resp
           ));
    end
    on_read_id(ev, p);

    // A command is read whole when its beats and every beat ahead of them in
    // the burst were OKAY.
    error_addr = ev.addr + 64'(16 * ev.beats);
    if (ev.kind == EV_READ_DONE && ev.resp != 2'd0) begin
      read_errors_seen++;
      error_addr = ev.addr + 64'(16 * ((ev.error_beat > 0) ? ev.error_beat : 0));
      last_read_error_addr = error_addr;
    end
    for (int i = 0; i < submitted[p].size(); i++) begin
      hem_ref_cmd record = submitted[p][i];
      logic [63:0] record_end = cmd_base[p] + 64'(32 * record.index + 32);
      if (record.index < first || record.index > last) continue;
      if (ev.kind == EV_READ_ADDR) record.fetched = 1'b1;
      if (ev.kind == EV_READ_DONE && record_end <= error_addr && !record.read_ok) begin
        record.read_ok = 1'b1;
        record.data_cycle = ev.cycle;
      end
    end
  endfunction

  function automatic void on_write(mem_event_t ev);
    int p = cpl_ring_of(ev.addr);
    int unsigned index;
    int unsigned occupancy;
    hem_cpl_t cpl = hem_cpl_t'(ev.data);
    hem_ref_cmd record;
    string problem;
    if (p < 0) begin
      fail($sformatf("write of 0x%016h outside every enabled completion ring", ev.addr));
      return;
    end
    if (ev.kind == EV_WRITE_ERROR) begin
      write_errors_seen++;
      note($sformatf(
           "partition %0d: completion write at %0d answered with SLVERR",
           p,
           int'((ev.addr - cpl_base[p]) >> 4)
           ));
      return;
    end
    index = int'((ev.addr - cpl_base[p]) >> 4);
    if (trace_host)
      note($sformatf("partition %0d: completion 0x%016h at %0d", p, cpl.cookie, index));
    if (ev.strb != '1) fail($sformatf("partition %0d: completion strobes 0x%04h", p, ev.strb));
    if (index != hw_cpl_index[p]) begin
      fail($sformatf(
           "partition %0d: completion written at index %0d, expected %0d", p, index, hw_cpl_index[p]
           ));
    end
    occupancy = (hw_cpl_index[p] + cpl_size[p] - cpl_cons_written[p]) % cpl_size[p];
    if (occupancy >= cpl_size[p] - 1) begin
      fail($sformatf(
           "partition %0d: completion written into a full ring (index %0d, CPL_CONS %0d)",
           p,
           index,
           cpl_cons_written[p]
           ));
    end
    if (submitted[p].size() == 0) begin
      fail($sformatf(
           "partition %0d: completion cookie 0x%016h with no command outstanding", p, cpl.cookie));
      return;
    end
    record = submitted[p][0];
    if (cpl.cookie != record.cmd.cookie) begin
      fail($sformatf(
           "partition %0d: completion cookie 0x%016h, expected 0x%016h of %s",
           p,
           cpl.cookie,
           record.cmd.cookie,
           cmd_str(
               record.cmd
           )
           ));
      return;
    end
    if (cpl.partition != 8'(p) || cpl.phase != hw_phase[p] || cpl.rsvd != '0) begin
      fail($sformatf(
           "partition %0d: completion fields partition %0d phase %0d reserved 0x%h",
           p,
           cpl.partition,
           cpl.phase,
           cpl.rsvd
           ));
    end
    if (!record.fetched || !record.rung) begin
      fail($sformatf(
           "partition %0d: completion of a command never fetched: %s", p, cmd_str(record.cmd)));
    end
    void'(submitted[p].pop_front());
    record.status = int'(cpl.status);
    record.done_cycle = ev.cycle;
    last_status[p] = record.status;
    problem = model.complete(p, record.cmd, record.status);
    if (problem != "") begin
      table_dump(int'(record.cmd.vrf), record.cmd.family);
      fail($sformatf("partition %0d: %s: %s", p, cmd_str(record.cmd), problem));
    end else begin
      pass();
    end
    status_count[record.status&15]++;
    cpl_latency[p].push_back(int'(record.done_cycle - record.doorbell_cycle));
    if (record.read_ok) engine_latency[p].push_back(int'(record.done_cycle - record.data_cycle));
    if (record.read_ok) begin
      if (record.cmd.opcode == OP_INSERT) begin
        insert_latency.push_back(int'(record.done_cycle - record.doorbell_cycle));
        insert_by_family[record.cmd.family].push_back(insert_latency[$]);
        insert_engine.push_back(int'(record.done_cycle - record.data_cycle));
      end else if (record.cmd.opcode == OP_DELETE) begin
        delete_latency.push_back(int'(record.done_cycle - record.doorbell_cycle));
        delete_by_family[record.cmd.family].push_back(delete_latency[$]);
        delete_engine.push_back(int'(record.done_cycle - record.data_cycle));
      end
    end
    unread[p].push_back(record);
    stored_count[p]++;
    done_cycles[p].push_back(ev.cycle);
    completions_seen++;
    hw_cpl_index[p] = (hw_cpl_index[p] + 1) % cpl_size[p];
    if (hw_cpl_index[p] == 0) hw_phase[p] = !hw_phase[p];
  endfunction

  // Routes of a small table, printed with a failed completion.
  function automatic void table_dump(int unsigned vrf, logic family);
    hem_ref_table t;
    if (!model.tables.exists(model.table_id(vrf, family))) return;
    t = model.tables[model.table_id(vrf, family)];
    if (t.size() > 24) return;
    foreach (t.routes[key]) begin
      note($sformatf("  table vrf %0d family %0d: %032h/%0d nh 0x%05h", vrf, family, key[127:0],
                     key[LEN_W+127:128], t.routes[key]));
    end
  endfunction

  // FALLING EDGE CHECKS
  // Fetches open a command's window before the lookups of the same edge are
  // given their answers; completions close it after them, so a lookup that
  // meets its command's completion in one cycle may see either table.
  function automatic void falling_edge();
    mem_event_t writes[$];
    mem_event_t ev;
    // Lookups in flight are dropped by reset; queued requests stay offered.
    if (!rst_n) begin
      expected[0].delete();
      expected[1].delete();
      u_mem.events.delete();
      return;
    end
    while (u_mem.events.size() != 0) begin
      ev = u_mem.events.pop_front();
      if (ev.kind == EV_READ_ADDR || ev.kind == EV_READ_DONE) on_read(ev);
      else writes.push_back(ev);
    end
    lane_accepts();
    foreach (writes[i]) on_write(writes[i]);
    lane_responses();
    lane_traffic();
  endfunction

  always @(negedge clk) falling_edge();

  // STATISTICS
  function automatic string target_text(bit met);
    string text;
    if (met) text = "met";
    else text = "MISSED";
    return text;
  endfunction

  function automatic void latency_report(string what, int values[$], int target_median = -1);
    string target = "";
    if (values.size() == 0) begin
      $display("MEASURE %s: no samples", what);
      return;
    end
    if (target_median >= 0) begin
      target = {" (target median ", target_text(percentile(values, 50) <= target_median), ")"};
    end
    $display("MEASURE %s: %0d samples, median %0d, 99th percentile %0d, max %0d cycles%s", what,
             values.size(), percentile(values, 50), percentile(values, 99),
             percentile(values, 100), target);
  endfunction

  function automatic void status_report();
    string text = "completion statuses:";
    for (int s = 0; s < 16; s++) begin
      if (status_count[s] != 0) text = {text, $sformatf(" %0d x%0d", s, status_count[s])};
    end
    $display("%s", text);
  endfunction

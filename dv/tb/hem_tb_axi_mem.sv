// Behavioural AXI4 host memory with backpressure, latency and error injection.
// Testbench code: bookkeeping in clocked blocks is blocking on purpose,
// variables start from their declared values, counters are int and widen
// narrower port fields, and records keep fields that only messages use.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
module hem_tb_axi_mem
  import hem_ref_pkg::*;
#(
    parameter int unsigned ID_W = 4
) (
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    input  logic            awvalid,
    output logic            awready,
    input  logic [ID_W-1:0] awid,
    input  logic [    63:0] awaddr,
    input  logic [     7:0] awlen,
    input  logic [     2:0] awsize,
    input  logic [     1:0] awburst,
    input  logic [     3:0] awcache,
    input  logic [     2:0] awprot,
    input  logic            wvalid,
    output logic            wready,
    input  logic [   127:0] wdata,
    input  logic [    15:0] wstrb,
    input  logic            wlast,
    output logic            bvalid,
    input  logic            bready,
    output logic [ID_W-1:0] bid,
    output logic [     1:0] bresp,
    input  logic            arvalid,
    output logic            arready,
    input  logic [ID_W-1:0] arid,
    input  logic [    63:0] araddr,
    input  logic [     7:0] arlen,
    input  logic [     2:0] arsize,
    input  logic [     1:0] arburst,
    input  logic [     3:0] arcache,
    input  logic [     2:0] arprot,
    output logic            rvalid,
    input  logic            rready,
    output logic [ID_W-1:0] rid,
    output logic [   127:0] rdata,
    output logic [     1:0] rresp,
    output logic            rlast
);

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned MAX_BEATS = 256;

  // EVENTS FOR THE TESTBENCH
  mem_event_t          events                                                   [$];

  // SETTINGS
  // The defaults answer a read in 2 cycles and a write in 1, always ready,
  // in request order. Jitter, reordering and interleaving are opt-in, so
  // that the latency figures of the tests written for the defaults keep
  // their meaning.
  int unsigned         ar_ready_pct = 100;
  int unsigned         aw_ready_pct = 100;
  int unsigned         w_ready_pct = 100;
  int unsigned         r_beat_pct = 100;  // chance that a ready beat is offered
  int unsigned         b_beat_pct = 100;  // chance that a ready write response is offered
  int unsigned         read_lat_min = 2;
  int unsigned         read_lat_max = 2;
  int unsigned         write_lat_min = 1;
  int unsigned         write_lat_max = 1;
  int unsigned         reorder_pct = 0;  // chance that a later due read goes first
  int unsigned         interleave_pct = 0;  // chance of a switch to another read between beats
  int unsigned         protocol_errors = 0;

  // Error injection: the next read or write that falls in [lo, hi) after
  // skipping the given number of matching ones gets SLVERR on every beat.
  bit                  read_err_armed = 1'b0;
  logic        [ 63:0] read_err_lo;
  logic        [ 63:0] read_err_hi;
  int                  read_err_skip;
  bit                  write_err_armed = 1'b0;
  logic        [ 63:0] write_err_lo;
  logic        [ 63:0] write_err_hi;
  int                  write_err_skip;

  // Beat error injection: the next read whose beats cover the address,
  // after skipping the given number of such reads, gets SLVERR on that beat
  // only and OKAY on the others.
  bit                  beat_err_armed = 1'b0;
  logic        [ 63:0] beat_err_addr;
  int                  beat_err_skip;
  int unsigned         beat_errors_given = 0;

  // STORAGE
  logic        [127:0] store                                                    [logic [59:0]];

  function automatic logic [127:0] peek(logic [63:0] addr);
    if (store.exists(addr[63:4])) return store[addr[63:4]];
    return '0;
  endfunction

  function automatic void poke(logic [63:0] addr, logic [127:0] data);
    store[addr[63:4]] = data;
  endfunction

  function automatic void fill(logic [63:0] addr, int unsigned bytes, logic [127:0] data);
    for (int unsigned b = 0; b < bytes; b += BEAT_BYTES) poke(addr + 64'(b), data);
  endfunction

  function automatic void arm_read_error(logic [63:0] lo, logic [63:0] hi, int skip);
    read_err_armed = 1'b1;
    read_err_lo = lo;
    read_err_hi = hi;
    read_err_skip = skip;
  endfunction

  function automatic void arm_read_beat_error(logic [63:0] addr, int skip = 0);
    beat_err_armed = 1'b1;
    beat_err_addr = {addr[63:4], 4'h0};
    beat_err_skip = skip;
  endfunction

  function automatic void arm_write_error(logic [63:0] lo, logic [63:0] hi, int skip);
    write_err_armed = 1'b1;
    write_err_lo = lo;
    write_err_hi = hi;
    write_err_skip = skip;
  endfunction

  function automatic void set_backpressure(int unsigned ready_pct, int unsigned lat_min,
                                           int unsigned lat_max);
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    r_beat_pct = ready_pct;
    b_beat_pct = 100;
    read_lat_min = lat_min;
    read_lat_max = lat_max;
    write_lat_min = lat_min;
    write_lat_max = lat_max;
    reorder_pct = 0;
    interleave_pct = 0;
  endfunction

  // Host round trip: each latency is spread evenly over +-jitter. Reads of
  // different IDs then come back out of order and interleaved.
  function automatic void set_latency(int unsigned read_lat, int unsigned write_lat,
                                      int unsigned jitter, int unsigned mix_pct = 50);
    read_lat_min = (read_lat > jitter + 1) ? read_lat - jitter : 1;
    read_lat_max = read_lat + jitter;
    write_lat_min = (write_lat > jitter + 1) ? write_lat - jitter : 1;
    write_lat_max = write_lat + jitter;
    reorder_pct = mix_pct;
    interleave_pct = mix_pct;
  endfunction

  function automatic void set_ready(int unsigned ready_pct);
    ar_ready_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    r_beat_pct = ready_pct;
    b_beat_pct = ready_pct;
  endfunction

  // Settings from the command line, over whatever a test set before:
  // +AXI_RD_LAT, +AXI_WR_LAT (the read latency when absent), +AXI_JITTER,
  // +AXI_READY_PCT, +AXI_MIX_PCT (reorder and interleave chance).
  function automatic void plusarg_settings();
    int unsigned read_lat;
    int unsigned write_lat;
    int unsigned jitter = 0;
    int unsigned pct;
    int unsigned mix_pct = 50;
    void'($value$plusargs("AXI_JITTER=%d", jitter));
    void'($value$plusargs("AXI_MIX_PCT=%d", mix_pct));
    if ($value$plusargs("AXI_RD_LAT=%d", read_lat)) begin
      write_lat = read_lat;
      void'($value$plusargs("AXI_WR_LAT=%d", write_lat));
      set_latency(read_lat, write_lat, jitter, mix_pct);
    end
    if ($value$plusargs("AXI_READY_PCT=%d", pct)) set_ready(pct);
  endfunction

  initial plusarg_settings();

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic longint unsigned due(int unsigned lat_min, int unsigned lat_max);
    return cycle + longint'($urandom_range(lat_max, lat_min));
  endfunction

  function automatic void protocol_error(string what);
    protocol_errors++;
    $error("AXI memory: %s", what);
  endfunction

  // TRANSACTION QUEUES
  typedef struct {
    logic [ID_W-1:0] id;
    logic [63:0]     addr;
    int unsigned     beats;
    logic [1:0]      resp;
    int              error_beat;  // the one beat in error, -1 for none
    int unsigned     sent;  // beats delivered
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned due;
  } bresp_t;

  burst_t reads[$];
  burst_t writes[$];
  beat_t wbeats[$];
  bresp_t bresps[$];
  int r_active = -1;  // read whose beat is on the R channel or next

  function automatic void check_burst(string name, logic [63:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                      logic [2:0] prot);
    logic [63:0] last = addr + 64'(int'(len) * BEAT_BYTES) + 64'(BEAT_BYTES - 1);
    if (burst != BURST_INCR) protocol_error($sformatf("%s burst type %0d", name, burst));
    if (size != 3'd4) protocol_error($sformatf("%s size %0d, expected 16 bytes", name, size));
    if (addr[3:0] != 4'd0) protocol_error($sformatf("%s address 0x%016h unaligned", name, addr));
    if (addr / PAGE_BYTES != last / PAGE_BYTES) begin
      protocol_error($sformatf("%s burst at 0x%016h crosses a 4 KB boundary", name, addr));
    end
    if (cache != 4'd0 || prot != 3'd0) begin
      protocol_error($sformatf("%s cache %0d prot %0d, both must be 0", name, cache, prot));
    end
  endfunction

  function automatic bit hits(logic [63:0] addr, int unsigned beats, logic [63:0] lo,
                              logic [63:0] hi);
    logic [63:0] last = addr + 64'(beats * BEAT_BYTES);
    return addr < hi && last > lo;
  endfunction

  // A read may send its next beat once it is due and no older read of its
  // ID is still open, because data of one ID returns in request order.
  function automatic bit read_may_send(int i);
    if (reads[i].due > cycle) return 1'b0;
    for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int pick_read();
    int ready_reads[$];
    if (r_active >= 0 && !chance(interleave_pct)) return r_active;
    if (reorder_pct == 0 && interleave_pct == 0) begin
      return (reads.size() != 0 && reads[0].due <= cycle) ? 0 : -1;
    end
    foreach (reads[i]) if (read_may_send(i)) ready_reads.push_back(i);
    if (ready_reads.size() == 0) return r_active;
    if (r_active < 0 && !chance(reorder_pct)) return ready_reads[0];
    return ready_reads[$urandom_range(ready_reads.size() - 1)];
  endfunction

  function automatic logic [1:0] beat_resp(burst_t b, int unsigned beat);
    if (b.resp != RESP_OKAY) return b.resp;
    if (b.error_beat == int'(beat)) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  // CHANNELS
  // Handshakes are sampled at the clock edge and the outputs for the next
  // cycle are set with nonblocking assignments. Queue bookkeeping is
  // blocking because only this block uses it.
  burst_t         ar_burst;
  burst_t         w_burst;
  beat_t          w_beat;
  bresp_t         b_next;
  bit             w_error;
  logic   [ 63:0] beat_addr;
  logic   [127:0] word;
  int             r_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      bresps.delete();
      r_active = -1;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
    end else begin
      // Read address
      if (arvalid && arready) begin
        check_burst("read", araddr, arlen, arsize, arburst, arcache, arprot);
        ar_burst = '{
            id: arid,
            addr: araddr,
            beats: int'(arlen) + 1,
            resp: RESP_OKAY,
            error_beat: -1,
            sent: 0,
            due: due(read_lat_min, read_lat_max)
        };
        if (read_err_armed && hits(araddr, ar_burst.beats, read_err_lo, read_err_hi)) begin
          if (read_err_skip == 0) begin
            ar_burst.resp  = RESP_SLVERR;
            read_err_armed = 1'b0;
          end else begin
            read_err_skip--;
          end
        end
        if (beat_err_armed && hits(araddr, ar_burst.beats, beat_err_addr, beat_err_addr + 1)) begin
          if (beat_err_skip == 0) begin
            ar_burst.error_beat = int'((beat_err_addr - araddr) / BEAT_BYTES);
            beat_err_armed = 1'b0;
            beat_errors_given++;
          end else begin
            beat_err_skip--;
          end
        end
        reads.push_back(ar_burst);
        events.push_back('{EV_READ_ADDR, araddr, ar_burst.beats, ar_burst.resp, cycle, '0, '0,
                         int'(arid), ar_burst.error_beat});
      end

      // Read data
      if (rvalid && rready) begin
        reads[r_active].sent++;
        if (rlast) begin
          events.push_back('{EV_READ_DONE, reads[r_active].addr, reads[r_active].beats,
                           (reads[r_active].error_beat >= 0) ? RESP_SLVERR : reads[r_active].resp,
                           cycle, '0, '0, int'(reads[r_active].id),
                           (reads[r_active].resp != RESP_OKAY) ? 0 : reads[r_active].error_beat});
          reads.delete(r_active);
          r_active = -1;
        end
      end
      if (!rvalid || rready) begin
        r_pick = pick_read();
        if (r_pick >= 0 && chance(r_beat_pct)) begin
          r_active  = r_pick;
          beat_addr = reads[r_pick].addr + 64'(reads[r_pick].sent * BEAT_BYTES);
          rvalid <= 1'b1;
          rid <= reads[r_pick].id;
          rresp <= beat_resp(reads[r_pick], reads[r_pick].sent);
          rdata <= (beat_resp(reads[r_pick], reads[r_pick].sent) == RESP_OKAY) ?
              peek(beat_addr) : '0;
          rlast <= (reads[r_pick].sent + 1 == reads[r_pick].beats);
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end
      end

      // Write address and data
      if (awvalid && awready) begin
        check_burst("write", awaddr, awlen, awsize, awburst, awcache, awprot);
        writes.push_back('{id: awid, addr: awaddr, beats: int'(awlen) + 1, resp: RESP_OKAY,
                         error_beat: -1, sent: 0, due: 0});
      end
      if (wvalid && wready) begin
        wbeats.push_back('{data: wdata, strb: wstrb, last: wlast});
        if (wbeats.size() > MAX_BEATS * (writes.size() + 1)) begin
          protocol_error("write data runs ahead of its address by more than a burst");
        end
      end

      // Commit a write once its address and every beat have arrived
      if (writes.size() > 0 && wbeats.size() >= writes[0].beats) begin
        w_burst = writes.pop_front();
        w_error = 1'b0;
        if (write_err_armed && hits(w_burst.addr, w_burst.beats, write_err_lo, write_err_hi)) begin
          if (write_err_skip == 0) begin
            w_error = 1'b1;
            write_err_armed = 1'b0;
          end else begin
            write_err_skip--;
          end
        end
        for (int unsigned b = 0; b < w_burst.beats; b++) begin
          w_beat = wbeats.pop_front();
          beat_addr = w_burst.addr + 64'(b * BEAT_BYTES);
          if (w_beat.last != (b + 1 == w_burst.beats)) begin
            protocol_error(
                $sformatf(
                "write at 0x%016h: WLAST on beat %0d of %0d", w_burst.addr, b + 1, w_burst.beats));
          end
          if (!w_error) begin
            word = peek(beat_addr);
            for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
              if (w_beat.strb[i]) word[i*8+:8] = w_beat.data[i*8+:8];
            end
            poke(beat_addr, word);
          end
          events.push_back('{w_error ? EV_WRITE_ERROR : EV_WRITE, beat_addr, w_burst.beats,
                           w_error ? RESP_SLVERR : RESP_OKAY, cycle, w_beat.data, w_beat.strb,
                           int'(w_burst.id), w_error ? 0 : -1});
        end
        bresps.push_back('{id: w_burst.id, resp: w_error ? RESP_SLVERR : RESP_OKAY,
                         due: due(write_lat_min, write_lat_max)});
      end

      // Write response
      if (!bvalid || bready) begin
        if (bresps.size() > 0 && bresps[0].due <= cycle && chance(b_beat_pct)) begin
          b_next = bresps.pop_front();
          bvalid <= 1'b1;
          bid <= b_next.id;
          bresp <= b_next.resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      awready <= chance(aw_ready_pct);
      wready  <= chance(w_ready_pct);
      arready <= chance(ar_ready_pct);
    end
  end

  // ASSERTIONS
  // A manager holds valid and its payload until the handshake.
  property p_hold_ar;
    @(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
        {arid, araddr, arlen, arsize, arburst}
    );
  endproperty

  property p_hold_aw;
    @(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
        {awid, awaddr, awlen, awsize, awburst}
    );
  endproperty

  property p_hold_w;
    @(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
        {wdata, wstrb, wlast}
    );
  endproperty

  a_hold_ar :
  assert property (p_hold_ar)
  else $error("AXI memory: AR changed before its handshake");
  a_hold_aw :
  assert property (p_hold_aw)
  else $error("AXI memory: AW changed before its handshake");
  a_hold_w :
  assert property (p_hold_w)
  else $error("AXI memory: W changed before its handshake");

  // The memory holds its own responses the same way.
  property p_hold_r;
    @(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
        {rid, rdata, rresp, rlast}
    );
  endproperty

  property p_hold_b;
    @(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable({bid, bresp});
  endproperty

  // No manager request while the block is in reset.
  property p_quiet_in_reset;
    @(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid;
  endproperty

  // A burst stays within one 4 KB page.
  property p_ar_page;
    @(posedge clk) disable iff (!rst_n) arvalid |->
        araddr[63:12] == (araddr + 64'(int'(arlen) * BEAT_BYTES) + 64'(BEAT_BYTES - 1)) >> 12;
  endproperty

  property p_aw_page;
    @(posedge clk) disable iff (!rst_n) awvalid |->
        awaddr[63:12] == (awaddr + 64'(int'(awlen) * BEAT_BYTES) + 64'(BEAT_BYTES - 1)) >> 12;
  endproperty

  a_hold_r :
  assert property (p_hold_r)
  else $error("AXI memory: R changed before its handshake");
  a_hold_b :
  assert property (p_hold_b)
  else $error("AXI memory: B changed before its handshake");
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("AXI memory: manager valid high in reset");
  a_ar_page :
  assert property (p_ar_page)
  else $error("AXI memory: read burst crosses a 4 KB boundary");
  a_aw_page :
  assert property (p_aw_page)
  else $error("AXI memory: write burst crosses a 4 KB boundary");

endmodule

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

  // EVENTS FOR THE TESTBENCH
  mem_event_t          events                                                   [$];

  // SETTINGS
  int unsigned         ar_ready_pct = 100;
  int unsigned         aw_ready_pct = 100;
  int unsigned         w_ready_pct = 100;
  int unsigned         r_beat_pct = 100;  // chance that a ready beat is offered
  int unsigned         read_lat_min = 2;
  int unsigned         read_lat_max = 2;
  int unsigned         write_lat_min = 1;
  int unsigned         write_lat_max = 1;
  int unsigned         protocol_errors = 0;

  // Error injection: the next read or write that falls in [lo, hi) after
  // skipping the given number of matching ones gets SLVERR.
  bit                  read_err_armed = 1'b0;
  logic        [ 63:0] read_err_lo;
  logic        [ 63:0] read_err_hi;
  int                  read_err_skip;
  bit                  write_err_armed = 1'b0;
  logic        [ 63:0] write_err_lo;
  logic        [ 63:0] write_err_hi;
  int                  write_err_skip;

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
    read_lat_min = lat_min;
    read_lat_max = lat_max;
    write_lat_min = lat_min;
    write_lat_max = lat_max;
  endfunction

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
  int unsigned read_beat;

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      bresps.delete();
      read_beat = 0;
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
        reads.push_back(ar_burst);
        events.push_back('{EV_READ_ADDR, araddr, ar_burst.beats, ar_burst.resp, cycle, '0, '0});
      end

      // Read data
      if (rvalid && rready) begin
        if (rlast) begin
          events.push_back('{EV_READ_DONE, reads[0].addr, reads[0].beats, reads[0].resp, cycle, '0,
                           '0});
          void'(reads.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
      if (!rvalid || rready) begin
        if (reads.size() > 0 && reads[0].due <= cycle && chance(r_beat_pct)) begin
          beat_addr = reads[0].addr + 64'(read_beat * BEAT_BYTES);
          rvalid <= 1'b1;
          rid <= reads[0].id;
          rresp <= reads[0].resp;
          rdata <= (reads[0].resp == RESP_OKAY) ? peek(beat_addr) : '0;
          rlast <= (read_beat + 1 == reads[0].beats);
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end
      end

      // Write address and data
      if (awvalid && awready) begin
        check_burst("write", awaddr, awlen, awsize, awburst, awcache, awprot);
        writes.push_back('{id: awid, addr: awaddr, beats: int'(awlen) + 1, resp: RESP_OKAY,
                         due: 0});
      end
      if (wvalid && wready) wbeats.push_back('{data: wdata, strb: wstrb, last: wlast});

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
                           w_error ? RESP_SLVERR : RESP_OKAY, cycle, w_beat.data, w_beat.strb});
        end
        bresps.push_back('{id: w_burst.id, resp: w_error ? RESP_SLVERR : RESP_OKAY,
                         due: due(write_lat_min, write_lat_max)});
      end

      // Write response
      if (!bvalid || bready) begin
        if (bresps.size() > 0 && bresps[0].due <= cycle) begin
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

endmodule

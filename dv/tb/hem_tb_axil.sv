// AXI4-Lite register driver with random channel delays.
// Testbench code: bookkeeping in the clocked block is blocking on purpose,
// variables start from their declared values, and counters are int.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
module hem_tb_axil #(
    parameter int unsigned ADDR_W  = 16,
    parameter int unsigned TIMEOUT = 5000
) (
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    output logic              awvalid,
    input  logic              awready,
    output logic [ADDR_W-1:0] awaddr,
    output logic [       2:0] awprot,
    output logic              wvalid,
    input  logic              wready,
    output logic [      31:0] wdata,
    output logic [       3:0] wstrb,
    input  logic              bvalid,
    output logic              bready,
    input  logic [       1:0] bresp,
    output logic              arvalid,
    input  logic              arready,
    output logic [ADDR_W-1:0] araddr,
    output logic [       2:0] arprot,
    input  logic              rvalid,
    output logic              rready,
    input  logic [      31:0] rdata,
    input  logic [       1:0] rresp
);

  int unsigned                  delay_pct = 30;  // chance of an idle cycle before each phase
  bit                           split_aw_w = 1'b1;  // address may lead data by a cycle
  int unsigned                  errors = 0;
  int unsigned                  accesses = 0;
  longint unsigned              last_accept_cycle;  // address handshake of the last access

  // REQUEST AND RESULT
  // A caller posts one access and waits for the done count to move. The
  // channels are driven from the clocked block below, so handshakes are
  // always judged on values sampled at the clock edge.
  bit                           req_pending = 1'b0;
  bit                           req_write;
  logic            [ADDR_W-1:0] req_addr;
  logic            [      31:0] req_data;
  logic            [       3:0] req_strb;
  longint unsigned              done_count = 0;
  logic            [      31:0] result_data;
  bit                           result_ok;

  typedef enum int {
    ST_IDLE,
    ST_DELAY,
    ST_ADDR,
    ST_RESP
  } state_e;

  state_e      state = ST_IDLE;
  bit          aw_done;
  bit          w_done;
  bit          data_held;  // wvalid waits one cycle behind awvalid
  int unsigned waited;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void finish(bit ok, logic [31:0] data);
    result_ok   = ok;
    result_data = data;
    req_pending = 1'b0;
    accesses++;
    done_count++;
  endfunction

  function automatic void fail(string what);
    errors++;
    $display("ERROR @%0d: AXI4-Lite: %s", cycle, what);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
      awprot  <= '0;
      arprot  <= '0;
      if (req_pending) finish(1'b0, '0);
      state = ST_IDLE;
    end else begin
      case (state)
        ST_IDLE, ST_DELAY: begin
          if (req_pending && !chance(delay_pct)) begin
            state   = ST_ADDR;
            aw_done = 1'b0;
            w_done  = 1'b0;
            waited  = 0;
            if (req_write) begin
              data_held = split_aw_w && $urandom_range(3) == 0;
              awvalid <= 1'b1;
              awaddr  <= req_addr;
              wvalid  <= !data_held;
              wdata   <= req_data;
              wstrb   <= req_strb;
            end else begin
              arvalid <= 1'b1;
              araddr  <= req_addr;
            end
          end else if (req_pending) begin
            state = ST_DELAY;
          end
        end

        ST_ADDR: begin
          waited++;
          if (req_write) begin
            if (awvalid && awready) begin
              aw_done = 1'b1;
              awvalid <= 1'b0;
            end
            if (wvalid && wready) begin
              w_done = 1'b1;
              wvalid <= 1'b0;
            end else if (data_held) begin
              data_held = 1'b0;
              wvalid <= 1'b1;
            end
            if (aw_done && w_done) begin
              last_accept_cycle = cycle;
              state = ST_RESP;
              waited = 0;
              bready <= !chance(delay_pct);
            end
          end else if (arvalid && arready) begin
            last_accept_cycle = cycle;
            arvalid <= 1'b0;
            state  = ST_RESP;
            waited = 0;
            rready <= !chance(delay_pct);
          end
          if (state == ST_ADDR && waited > TIMEOUT) begin
            fail($sformatf(
                 "%s 0x%04h not accepted (address %s, data %s)",
                 req_write ? "write" : "read",
                 req_addr,
                 (aw_done || !req_write) ? "taken" : "waiting",
                 w_done ? "taken" : "waiting"
                 ));
            awvalid <= 1'b0;
            wvalid  <= 1'b0;
            arvalid <= 1'b0;
            state = ST_IDLE;
            finish(1'b0, '0);
          end
        end

        ST_RESP: begin
          waited++;
          if (req_write && bvalid && bready) begin
            if (bresp != 2'd0) fail($sformatf("write 0x%04h response %0d", req_addr, bresp));
            bready <= 1'b0;
            state = ST_IDLE;
            finish(bresp == 2'd0, '0);
          end else if (!req_write && rvalid && rready) begin
            if (rresp != 2'd0) fail($sformatf("read 0x%04h response %0d", req_addr, rresp));
            rready <= 1'b0;
            state = ST_IDLE;
            finish(rresp == 2'd0, rdata);
          end else if (waited > TIMEOUT) begin
            fail($sformatf("%s 0x%04h got no response", req_write ? "write" : "read", req_addr));
            bready <= 1'b0;
            rready <= 1'b0;
            state = ST_IDLE;
            finish(1'b0, '0);
          end else begin
            if (req_write) bready <= bready || !chance(delay_pct);
            else rready <= rready || !chance(delay_pct);
          end
        end

        default: state = ST_IDLE;
      endcase
    end
  end

  // CALLER SIDE
  // Accesses from several threads are serialized by the caller's queue.
  task automatic access (bit write, logic [ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb,
                         output logic [31:0] read_data, output bit ok);
    longint unsigned ticket = done_count;
    req_write = write;
    req_addr = addr;
    req_data = data;
    req_strb = strb;
    req_pending = 1'b1;
    wait (done_count != ticket);
    read_data = result_data;
    ok = result_ok;
  endtask

  // ASSERTIONS
  property p_b_stable;
    @(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
        bresp
    );
  endproperty

  property p_r_stable;
    @(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
        {rdata, rresp}
    );
  endproperty

  a_b_stable :
  assert property (p_b_stable)
  else $error("AXI4-Lite: B changed before its handshake");
  a_r_stable :
  assert property (p_r_stable)
  else $error("AXI4-Lite: R changed before its handshake");

endmodule

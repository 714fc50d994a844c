// ECC check of the words the tree engine reads through its probes and sibling reads.
module hem_maint_ecc
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter type probe_rsp_t = hem_probe_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic idle_i,  // engine idle, between commands
    input logic family_i,
    input logic [VRF_W-1:0] vrf_i,
    input logic tree_i,  // tree command, whose paths are searched again
    input logic default_i,  // default route command
    input logic accept_i,  // probe wave accepted
    input logic live_i,  // probe wave in flight
    input logic [WAVE_ID_W-1:0] wave_i,
    input logic done_i,  // probe wave done
    input logic [ADDR_W-1:0] start_i,  // probe fields of the pass
    input logic [ADDR_W-1:0] bound_i,
    input logic bound_valid_i,
    input logic [LEN_W-1:0] len_i,
    output logic [ADDR_W-1:0] probe_start_o,  // probe fields of the next wave
    output logic probe_bound_valid_o,
    output logic [LEN_W-1:0] probe_len_o,
    output logic retry_o,  // with done_i, another probe of the pass follows
    input hem_tap_root_t [1:0] tap_root_i,
    input hem_tap_default_t [1:0] tap_default_i,
    input hem_tap_node_t [1:0][1:0][MAX_STAGES-1:0] tap_node_i,
    input probe_rsp_t [1:0] probe_rsp_i,
    output logic [1:0] capture_clear_o,  // per path capture
    output logic [1:0] capture_enable_o,
    output hem_tap_root_t [1:0] capture_root_o,
    output hem_tap_default_t [1:0] capture_default_o,
    output hem_tap_node_t [1:0][1:0][MAX_STAGES-1:0] capture_node_o,
    output probe_rsp_t [1:0] capture_rsp_o,
    output logic default_error_o,  // default word uncorrectable in every copy read
    input logic [MAX_STAGES-1:0] read_tap_i,  // lane 0 tap of a sibling read
    output hem_node_t [MAX_STAGES-1:0] read_node_o,
    output logic read_error_o,  // a sibling read uncorrectable in both copies
    output hem_ecc_event_t [1:0] event_o  // per copy
);

  localparam int unsigned VRF_IDX_W = (CFG.vrfs > 1) ? $clog2(CFG.vrfs) : 1;

  // RETRY STATE
  // A path that reads an uncorrectable word in its own copy is searched
  // again with both lanes on its key, one copy each, and its capture takes
  // every word from a copy that reads it clean. The other path's capture
  // keeps what it holds. retry_q names the path that the wave in flight,
  // or the next one, serves, and is zero for the first wave of a pass.
  logic [1:0]                 retry_q;
  logic [1:0]                 pending_q;  // paths still to search again
  logic [1:0]                 bad_q;  // lanes that read an uncorrectable word in this wave
  logic                       failed_q;  // both copies failed in this retry

  // HITS
  logic [1:0]                 root_hit;
  logic [1:0]                 root_good;
  logic [1:0]                 root_bad;
  logic [1:0]                 default_hit;
  logic [1:0]                 default_good;
  logic [1:0]                 default_bad;
  logic [1:0]                 rsp_hit;
  logic [1:0][MAX_STAGES-1:0] node_good;
  logic [1:0][MAX_STAGES-1:0] node_bad;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      root_hit[lane] = live_i && tap_root_i[lane].valid && tap_root_i[lane].wave == wave_i;
      root_good[lane] = root_hit[lane] && tap_root_i[lane].ecc != ECC_UNCORRECTABLE;
      root_bad[lane] = root_hit[lane] && tap_root_i[lane].ecc == ECC_UNCORRECTABLE;
      default_hit[lane] = live_i && tap_default_i[lane].valid && tap_default_i[lane].wave == wave_i;
      default_good[lane] = default_hit[lane] && tap_default_i[lane].ecc != ECC_UNCORRECTABLE;
      default_bad[lane] = default_hit[lane] && tap_default_i[lane].ecc == ECC_UNCORRECTABLE;
      rsp_hit[lane] = live_i && probe_rsp_i[lane].valid && probe_rsp_i[lane].wave == wave_i;
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        node_good[lane][stage] = live_i && tap_node_i[lane][family_i][stage].valid &&
            tap_node_i[lane][family_i][stage].wave == wave_i &&
            tap_node_i[lane][family_i][stage].ecc != ECC_UNCORRECTABLE;
        node_bad[lane][stage] = live_i && tap_node_i[lane][family_i][stage].valid &&
            tap_node_i[lane][family_i][stage].wave == wave_i &&
            tap_node_i[lane][family_i][stage].ecc == ECC_UNCORRECTABLE;
      end
    end
  end

  // CAPTURE FEED
  // Each capture takes its own lane's taps. In a retry of its path a word
  // that is bad on its own lane comes from the other lane, which read the
  // same word from the other copy in the same cycle. The captures drop
  // uncorrectable words, so a word bad in both copies is never captured.
  logic [1:0] own_root;
  logic [1:0] own_rsp;
  logic [1:0][MAX_STAGES-1:0] own_node;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      logic other;
      other = lane == 0;
      capture_clear_o[lane] = accept_i && (retry_q == '0 || retry_q[lane]);
      capture_enable_o[lane] = live_i && (retry_q == '0 || retry_q[lane]);

      own_root[lane] = !(retry_q[lane] && !root_good[lane] && root_good[other]);
      own_rsp[lane] = !(retry_q[lane] && probe_rsp_i[lane].error && rsp_hit[other] &&
                        !probe_rsp_i[other].error);
      capture_root_o[lane] = own_root[lane] ? tap_root_i[lane] : tap_root_i[other];
      capture_rsp_o[lane] = own_rsp[lane] ? probe_rsp_i[lane] : probe_rsp_i[other];

      // Both lanes read the one default word of the VRF, so it is always
      // taken from a clean copy.
      capture_default_o[lane] = (!default_good[lane] && default_good[other]) ?
          tap_default_i[other] : tap_default_i[lane];

      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        own_node[lane][stage] = !(retry_q[lane] && !node_good[lane][stage] &&
                                  node_good[other][stage]);
        for (int unsigned family = 0; family < 2; family++) begin
          capture_node_o[lane][family][stage] = own_node[lane][stage] ?
              tap_node_i[lane][family_i][stage] : tap_node_i[other][family_i][stage];
        end
      end
    end
  end

  // PASS SEQUENCE
  logic [1:0] lane_bad;
  logic [1:0] bad;
  logic       failed;
  logic [1:0] pending_next;
  logic [1:0] retry_next;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      lane_bad[lane] = root_bad[lane] || node_bad[lane] != '0 ||
          (rsp_hit[lane] && probe_rsp_i[lane].error);
    end
    bad    = bad_q | lane_bad;
    failed = failed_q || (rsp_hit == 2'b11 && probe_rsp_i[0].error && probe_rsp_i[1].error);
    if (retry_q == '0) begin
      pending_next = tree_i ? bad : '0;
    end else begin
      pending_next = failed ? '0 : pending_q & ~retry_q;
    end
    retry_next = pending_next[0] ? 2'b01 : pending_next[1] ? 2'b10 : 2'b00;
  end

  assign retry_o = done_i && retry_next != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_q   <= '0;
      pending_q <= '0;
      bad_q     <= '0;
      failed_q  <= 1'b0;
    end else if (idle_i) begin
      retry_q   <= '0;
      pending_q <= '0;
      bad_q     <= '0;
      failed_q  <= 1'b0;
    end else if (accept_i) begin
      bad_q    <= '0;
      failed_q <= 1'b0;
    end else if (live_i && done_i) begin
      retry_q   <= retry_next;
      pending_q <= pending_next;
    end else if (live_i) begin
      bad_q    <= bad;
      failed_q <= failed;
    end
  end

  // PROBE FIELDS
  // A retry of lane 1's path carries the boundary key on both lanes, and a
  // retry of lane 0's path the start key on both.
  always_comb begin
    probe_start_o       = start_i;
    probe_bound_valid_o = bound_valid_i;
    probe_len_o         = len_i;
    if (retry_q[0]) begin
      probe_bound_valid_o = 1'b0;
    end else if (retry_q[1] && bound_valid_i) begin
      probe_start_o = bound_i;
      probe_len_o   = '0;
    end
  end

  // DEFAULT WORD
  logic default_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      default_error_q <= 1'b0;
    end else if (idle_i || accept_i) begin
      default_error_q <= 1'b0;
    end else if (default_bad != '0 && default_good == '0) begin
      default_error_q <= 1'b1;
    end
  end

  assign default_error_o = default_error_q;

  // SIBLING READS
  // A read returns each copy on its own lane in the same cycle, so a word
  // bad in copy 0 is taken from copy 1 without another read.
  logic [MAX_STAGES-1:0] read_bad0;
  logic [MAX_STAGES-1:0] read_good1;
  logic [MAX_STAGES-1:0] read_bad1;
  logic [MAX_STAGES-1:0] read_fail;

  always_comb begin
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      logic same;
      same = tap_node_i[1][family_i][stage].valid &&
          tap_node_i[1][family_i][stage].wave == tap_node_i[0][family_i][stage].wave &&
          tap_node_i[1][family_i][stage].ptr == tap_node_i[0][family_i][stage].ptr;
      read_bad0[stage] = tap_node_i[0][family_i][stage].ecc == ECC_UNCORRECTABLE;
      read_good1[stage] = same && tap_node_i[1][family_i][stage].ecc != ECC_UNCORRECTABLE;
      read_bad1[stage] = same && tap_node_i[1][family_i][stage].ecc == ECC_UNCORRECTABLE;
      read_fail[stage] = read_tap_i[stage] && read_bad0[stage] && !read_good1[stage];
      if (!read_bad0[stage]) begin
        read_node_o[stage] = tap_node_i[0][family_i][stage].node;
      end else if (read_good1[stage]) begin
        read_node_o[stage] = tap_node_i[1][family_i][stage].node;
      end else begin
        read_node_o[stage] = '0;
      end
    end
  end

  logic read_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_q <= 1'b0;
    end else if (idle_i || accept_i) begin
      read_error_q <= 1'b0;
    end else if (read_fail != '0) begin
      read_error_q <= 1'b1;
    end
  end

  assign read_error_o = read_error_q;

  // ERROR EVENTS
  // A word that stops the command is counted for every copy that read it
  // uncorrectable. The taps carry no syndrome, so none is logged.
  logic [           1:0] event_copy;
  logic [   CLASS_W-1:0] event_source;
  logic [     PTR_W-1:0] event_word;
  logic [     PTR_W-1:0] table_word;
  logic [MAX_STAGES-1:0] probe_fail;

  assign table_word = PTR_W'({family_i, vrf_i[VRF_IDX_W-1:0]});

  // A reduced build has fewer VRFs than the field can name.
  logic unused_vrf;
  assign unused_vrf = ^vrf_i;

  always_comb begin
    event_copy   = '0;
    event_source = ECC_SRC_ROOT;
    event_word   = table_word;
    for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
      probe_fail[stage] = retry_q != '0 && (node_bad[0][stage] || node_bad[1][stage]) &&
          !node_good[0][stage] && !node_good[1][stage];
    end
    if (retry_q != '0 && root_bad != '0 && root_good == '0) begin
      event_copy = root_bad;
    end else if (default_i && default_bad != '0 && default_good == '0) begin
      event_copy   = default_bad;
      event_source = ECC_SRC_DEFAULT;
    end else begin
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        if (probe_fail[stage]) begin
          event_copy = {node_bad[1][stage], node_bad[0][stage]};
          event_source = CLASS_W'(class_of(family_i, stage));
          event_word   = node_bad[0][stage] ? tap_node_i[0][family_i][stage].ptr :
              tap_node_i[1][family_i][stage].ptr;
        end
        if (read_fail[stage]) begin
          event_copy   = {read_bad1[stage], 1'b1};
          event_source = CLASS_W'(class_of(family_i, stage));
          event_word   = tap_node_i[0][family_i][stage].ptr;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_o <= '0;
    end else begin
      for (int unsigned copy = 0; copy < 2; copy++) begin
        event_o[copy] <= '{
            valid: event_copy[copy],
            ecc: ECC_UNCORRECTABLE,
            source: event_source,
            word: event_word,
            granule: '0,
            syndrome: '0
        };
      end
    end
  end

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(retry_q))
  else $error("hem_maint_ecc: two paths searched again at once");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_fail | probe_fail))
  else $error("hem_maint_ecc: two stopping words in one cycle");

  // Both lanes of a retry search one key in one bubble, so their taps and
  // answers arrive together.
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_q != '0 && live_i |-> rsp_hit[0] == rsp_hit[1])
  else $error("hem_maint_ecc: answers of a retry on different cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
      retry_q != '0 && live_i |-> root_hit[0] == root_hit[1])
  else $error("hem_maint_ecc: root taps of a retry on different cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
      retry_o |-> tree_i && (retry_q != '0 || bad != '0))
  else $error("hem_maint_ecc: retry without an uncorrectable word");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule

// Wave atomicity for one tracked lookup and one tracked wave: every level read on the same side of the wave.
module hem_wave_check #(
    parameter int unsigned LEVELS = 4,  // memories on the path, root table first
    parameter int unsigned READ_LIFE = 12,  // cycles from the accept to the last read
    parameter int unsigned WRITE_LIFE = 9  // cycles from the wave accept to its last write
) (
    input logic              clk,
    input logic              rst_n,
    input logic              lookup_mark_i,  // tracked lookup accepted
    input logic              wave_mark_i,    // tracked wave accepted
    input logic [LEVELS-1:0] read_i,         // tracked lookup reads the level
    input logic [LEVELS-1:0] write_i         // a maintenance write meets the level
);

  localparam int unsigned AGE_W = $clog2(READ_LIFE + WRITE_LIFE + 2);

  // TRACKERS
  // A session holds one lookup and one wave, the first of each marked in
  // it, and ends when neither is live. Reads count while the lookup is live, writes
  // while the wave is.
  logic lookup_marked_q;
  logic wave_marked_q;
  logic [AGE_W-1:0] lookup_age_q;
  logic [AGE_W-1:0] wave_age_q;
  logic lookup_live;
  logic wave_live;
  logic lookup_take;
  logic wave_take;
  logic session_end;

  assign lookup_live = lookup_marked_q && lookup_age_q <= AGE_W'(READ_LIFE);
  assign wave_live = wave_marked_q && wave_age_q <= AGE_W'(WRITE_LIFE);
  assign lookup_take = lookup_mark_i && !lookup_marked_q;
  assign wave_take = wave_mark_i && !wave_marked_q;
  assign session_end = (lookup_marked_q || wave_marked_q) && !lookup_live && !wave_live
      && !lookup_take && !wave_take;

  // SIDES
  // before_q[i]: the lookup read level i while the wave had not yet written it.
  logic [LEVELS-1:0] read_q;
  logic [LEVELS-1:0] written_q;
  logic [LEVELS-1:0] before_q;
  logic [LEVELS-1:0] read_now;
  logic [LEVELS-1:0] write_now;

  assign read_now  = lookup_live ? read_i : '0;
  assign write_now = wave_live ? write_i : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_marked_q <= 1'b0;
      wave_marked_q   <= 1'b0;
      lookup_age_q    <= '0;
      wave_age_q      <= '0;
      read_q          <= '0;
      written_q       <= '0;
      before_q        <= '0;
    end else if (session_end) begin
      lookup_marked_q <= 1'b0;
      wave_marked_q   <= 1'b0;
      lookup_age_q    <= '0;
      wave_age_q      <= '0;
      read_q          <= '0;
      written_q       <= '0;
      before_q        <= '0;
    end else begin
      if (lookup_take) begin
        lookup_marked_q <= 1'b1;
        lookup_age_q    <= AGE_W'(1);
      end else if (lookup_marked_q && lookup_age_q != '1) begin
        lookup_age_q <= lookup_age_q + 1'b1;
      end
      if (wave_take) begin
        wave_marked_q <= 1'b1;
        wave_age_q    <= AGE_W'(1);
      end else if (wave_marked_q && wave_age_q != '1) begin
        wave_age_q <= wave_age_q + 1'b1;
      end
      read_q    <= read_q | read_now;
      written_q <= written_q | write_now;
      before_q  <= before_q | (read_now & ~written_q & ~write_now);
    end
  end

  // RULES
  logic [LEVELS-1:0] known;
  logic side_ok;
  logic meet_ok;
  logic late_ok;
  logic record_ok;

  assign known = read_q & written_q;

  always_comb begin
    side_ok = 1'b1;
    for (int unsigned i = 0; i < LEVELS; i++) begin
      for (int unsigned j = i + 1; j < LEVELS; j++) begin
        if (known[i] && known[j] && before_q[i] != before_q[j]) begin
          side_ok = 1'b0;
        end
      end
    end
  end

  assign meet_ok = (read_i & write_i) == '0;
  assign late_ok = lookup_live || read_i == '0;
  assign record_ok = (before_q & ~read_q) == '0 && (read_q & ~written_q & ~before_q) == '0
      && (lookup_marked_q || read_q == '0) && (wave_marked_q || written_q == '0);

  // ASSERTIONS
  // Each property is one clocked expression, so the formal tools read it too.

  // Every level on the same side of the wave
  assert property (@(posedge clk) !rst_n || side_ok)
  else $error("hem_wave_check: lookup read levels %b before the wave and %b after", before_q & known,
              ~before_q & known);

  // No read in the cycle of a write
  assert property (@(posedge clk) !rst_n || meet_ok)
  else $error("hem_wave_check: lookup read meets a write at levels %b", read_i & write_i);

  // Reads only in the lookup's own window
  assert property (@(posedge clk) !rst_n || late_ok)
  else $error("hem_wave_check: tracked lookup read levels %b after its window", read_i);

  // Tracker record consistent, which keeps the induction from unreachable records
  assert property (@(posedge clk) !rst_n || record_ok)
  else $error("hem_wave_check: tracker record out of step");

  // COVER
  // The root table and a deeper level both written, read before and after.
  cover property (@(posedge clk) rst_n && known[0] && known[LEVELS-2] && before_q[0]
      && before_q[LEVELS-2]);
  cover property (@(posedge clk) rst_n && known[0] && known[LEVELS-2] && !before_q[0]
      && !before_q[LEVELS-2]);

  // Every level met on either side
  for (genvar i = 0; i < LEVELS; i++) begin : g_cover
    cover property (@(posedge clk) rst_n && known[i] && before_q[i]);
    cover property (@(posedge clk) rst_n && known[i] && !before_q[i]);
  end

endmodule

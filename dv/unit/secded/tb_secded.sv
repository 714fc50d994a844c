// Unit testbench of the SECDED encoder and decoder over every single and double flip.
module tb;
  import hem_pkg::*;

  localparam int unsigned WIDTHS = 7;
  localparam int unsigned WIDTH_LIST[WIDTHS] = '{8, 21, 26, 64, 90, 125, 128};
  localparam int unsigned RANDOM_WORDS = 4;  // random data values per width, besides 0 and all ones
  localparam int unsigned LINEAR_PAIRS = 64;
  localparam time WATCHDOG = 64'd50_000_000;

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;
  int unsigned turn = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL: %s", what);
    end
  endfunction

  function automatic logic [127:0] random_data();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Smallest r with 2^r >= data + r + 1, plus the overall parity bit.
  function automatic int unsigned expected_check_w(int unsigned data_w);
    int unsigned r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // Code positions count from 1, the check bits sit at the powers of two and
  // data bit 0 at position 3.
  function automatic int unsigned code_position(int unsigned index);
    int unsigned position = 0;
    int unsigned data_seen = 0;
    forever begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (data_seen == index) return position;
        data_seen++;
      end
    end
  endfunction

  // WIDTHS
  for (genvar w = 0; w < WIDTHS; w++) begin : g_width
    localparam int unsigned DATA_W = WIDTH_LIST[w];
    localparam int unsigned CHECK_W = secded_check_w(DATA_W);
    localparam int unsigned WORD_W = DATA_W + CHECK_W;

    logic     [ DATA_W-1:0] enc_data;
    logic     [CHECK_W-1:0] enc_check;
    logic     [ DATA_W-1:0] dec_data;
    logic     [CHECK_W-1:0] dec_check;
    logic     [ DATA_W-1:0] dec_data_out;
    hem_ecc_e               dec_ecc;
    logic     [CHECK_W-1:0] dec_syndrome;

    hem_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i (enc_data),
        .check_o(enc_check)
    );

    hem_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .data_i    (dec_data),
        .check_i   (dec_check),
        .data_o    (dec_data_out),
        .ecc_o     (dec_ecc),
        .syndrome_o(dec_syndrome)
    );

    task automatic encode(input logic [DATA_W-1:0] data, output logic [WORD_W-1:0] word);
      enc_data = data;
      #1;
      word = {enc_check, data};
    endtask

    task automatic decode(input logic [WORD_W-1:0] word);
      {dec_check, dec_data} = word;
      #1;
    endtask

    // Extended Hamming code with even overall parity in the top check bit.
    function automatic logic [CHECK_W-1:0] reference_check(logic [DATA_W-1:0] data);
      logic [CHECK_W-1:0] check_bits = '0;
      for (int unsigned i = 0; i < DATA_W; i++) begin
        if (data[i]) begin
          for (int unsigned k = 0; k < CHECK_W - 1; k++) begin
            if (((code_position(i) >> k) & 1) != 0) check_bits[k] = !check_bits[k];
          end
        end
      end
      check_bits[CHECK_W-1] = ^{data, check_bits[CHECK_W-2:0]};
      return check_bits;
    endfunction

    task automatic sweep(input logic [DATA_W-1:0] data);
      logic [WORD_W-1:0] word;
      logic [CHECK_W-1:0] single_syndrome[WORD_W];
      int unsigned doubles_bad = 0;
      bit distinct = 1'b1;

      encode(data, word);
      check(word[WORD_W-1:DATA_W] == reference_check(data),
            $sformatf("width %0d data %0h: check bits %0h, expected %0h", DATA_W, data,
                      word[WORD_W-1:DATA_W], reference_check(data)));

      // No flip
      decode(word);
      check(dec_ecc == ECC_CLEAN && dec_syndrome == '0 && dec_data_out == data,
            $sformatf("width %0d data %0h: clean word gives ecc %s syndrome %0h data %0h",
                      DATA_W, data, dec_ecc.name(), dec_syndrome, dec_data_out));

      // Every single flip
      for (int unsigned i = 0; i < WORD_W; i++) begin
        decode(word ^ (WORD_W'(1) << i));
        single_syndrome[i] = dec_syndrome;
        check(dec_ecc == ECC_CORRECTED && dec_syndrome != '0 && dec_data_out == data,
              $sformatf("width %0d data %0h bit %0d: ecc %s syndrome %0h data %0h",
                        DATA_W, data, i, dec_ecc.name(), dec_syndrome, dec_data_out));
      end

      // The error log names the bit by its syndrome, so no two positions may share one.
      for (int unsigned i = 0; i < WORD_W; i++) begin
        for (int unsigned j = i + 1; j < WORD_W; j++) begin
          if (single_syndrome[i] == single_syndrome[j]) distinct = 1'b0;
        end
      end
      check(distinct, $sformatf("width %0d: two single flips share a syndrome", DATA_W));

      // Every double flip
      for (int unsigned i = 0; i < WORD_W; i++) begin
        for (int unsigned j = i + 1; j < WORD_W; j++) begin
          decode(word ^ (WORD_W'(1) << i) ^ (WORD_W'(1) << j));
          if (dec_ecc != ECC_UNCORRECTABLE || dec_syndrome == '0) begin
            doubles_bad++;
            if (doubles_bad <= 4) begin
              $display("FAIL: width %0d data %0h bits %0d and %0d: ecc %s syndrome %0h", DATA_W,
                       data, i, j, dec_ecc.name(), dec_syndrome);
            end
          end
        end
      end
      check(doubles_bad == 0, $sformatf("width %0d data %0h: %0d of %0d double flips not flagged",
                                        DATA_W, data, doubles_bad, WORD_W * (WORD_W - 1) / 2));
    endtask

    // Check bits of a ^ b equal check(a) ^ check(b) ^ check(0) for any
    // linear code, with or without inverted check bits.
    task automatic linearity();
      logic [WORD_W-1:0] zero_word;
      logic [WORD_W-1:0] a_word;
      logic [WORD_W-1:0] b_word;
      logic [WORD_W-1:0] sum_word;
      logic [DATA_W-1:0] a;
      logic [DATA_W-1:0] b;
      encode('0, zero_word);
      for (int unsigned n = 0; n < LINEAR_PAIRS; n++) begin
        a = DATA_W'(random_data());
        b = DATA_W'(random_data());
        encode(a, a_word);
        encode(b, b_word);
        encode(a ^ b, sum_word);
        check(sum_word == (a_word ^ b_word ^ zero_word),
              $sformatf("width %0d: check bits of %0h ^ %0h not linear", DATA_W, a, b));
      end
    endtask

    initial begin
      enc_data  = '0;
      dec_data  = '0;
      dec_check = '0;
      wait (turn == w);

      check(CHECK_W == expected_check_w(DATA_W),
            $sformatf("secded_check_w(%0d) is %0d, expected %0d", DATA_W, CHECK_W,
                      expected_check_w(DATA_W)));
      sweep('0);
      sweep('1);
      for (int unsigned n = 0; n < RANDOM_WORDS; n++) sweep(DATA_W'(random_data()));
      linearity();
      $display("width %0d: %0d check bits, %0d passed, %0d failed so far", DATA_W, CHECK_W, passed,
               failed);
      turn = w + 1;
    end
  end

  // FIXED WIDTHS
  // The three widths the specification names.
  initial begin
    check(secded_check_w(128) == 9, "secded_check_w(128) is not 9");
    check(secded_check_w(64) == 8, "secded_check_w(64) is not 8");
    check(secded_check_w(8) == 5, "secded_check_w(8) is not 5");
  end

  // VERDICT
  initial begin
    wait (turn == WIDTHS);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_secded failed");
    $finish;
  end

  initial begin
    #(WATCHDOG);
    $display("watchdog: simulation ran past %0t", WATCHDOG);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "tb_secded watchdog");
  end

endmodule

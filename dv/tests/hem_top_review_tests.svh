  // CORNER CASES OF THE UPDATE SIDE
  localparam int unsigned REVIEW_TEST_BASE = 7000;
  localparam int unsigned REVIEW_OVF_CLASS = 16;  // class of the overflow table

  string review_tests[$] = '{"ovf_cap"};

  // Dispatch number of a test of this list, 0 when it is not one
  function automatic int unsigned review_number(string name);
    foreach (review_tests[i]) if (review_tests[i] == name) return REVIEW_TEST_BASE + i + 1;
    return 0;
  endfunction

  // An IPv6 route longer than /64 from a partition at its cap of overflow
  // entries is refused as cap exceeded, because the table itself still has
  // free entries. Overflow full is kept for a table without one.
  task automatic test_ovf_cap();
    hem_cmd_t cmd;
    int unsigned cap = 2;
    int unsigned vrf = 20;
    start_test();
    map_vrf(vrf, 1, 1'b1);
    acct_write(1, REVIEW_OVF_CLASS, REG_ACCOUNT_CAP, cap, 1'b0);

    for (int unsigned i = 0; i < cap + 2; i++) begin
      cmd = gen.make_cmd(OP_INSERT, FAM_V6, vrf, 128'h2001_0db8 << 96 | 128'(i), 128, 20'(i + 1));
      if (i >= cap) expect_status(cmd, ST_CAP_EXCEEDED);
      submit(1, cmd);
    end
    wait_commands();
    expect_used(1, REVIEW_OVF_CLASS, cap, "partition 1 at its overflow cap");
    sweep('{vrf});

    // Raising the cap lets the same route in
    acct_write(1, REVIEW_OVF_CLASS, REG_ACCOUNT_CAP, cap + 1, 1'b0);
    ins(1, vrf, FAM_V6, 128'h2001_0db8 << 96 | 128'(cap), 128, 20'h7);
    wait_commands();
    expect_used(1, REVIEW_OVF_CLASS, cap + 1, "after the cap was raised");
    sweep('{vrf});
  endtask

  // DISPATCH
  initial
    forever begin
      wait (test_go == REVIEW_TEST_BASE + 1);
      test_ovf_cap();
      test_go = 0;
    end

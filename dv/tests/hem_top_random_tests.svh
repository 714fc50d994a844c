  // RANDOM COMMANDS WITH WEIGHTS AND RESERVATIONS CHANGING
  // Every partition sends random commands to eight VRFs of its own while
  // both lanes look up at full rate, and a register thread keeps rewriting
  // the weights, MAX_WEIGHT and the reservations of the leaf and stage-6
  // classes of both families. The reservations stay far below the free
  // words, so every one is taken, and the caps stay at the class depth, so
  // no command is refused for its words: every completion and every answer
  // comes from the reference model. At the end every tree is checked, the
  // words of every class are accounted for, and each partition's
  // ACCT_USED equals the words its trees hold.
  localparam int unsigned CHURN_CLASSES[4] = '{8 + 7, 8 + 6, 7, 6};
  localparam int unsigned CHURN_RESERVATION = 16;  // largest reservation written

  bit          churn_on = 1'b0;
  int unsigned churn_writes = 0;

  task automatic account_churn();
    while (churn_on) begin
      int unsigned weight[PARTS];
      int unsigned top = 1;
      foreach (weight[p]) begin
        weight[p] = $urandom_range(1, 255);
        if (weight[p] > top) top = weight[p];
      end

      // MAX_WEIGHT never falls below a weight in use
      reg_write(REG_MAX_WEIGHT, 255);
      foreach (weight[p]) reg_write(preg(p, P_WEIGHT), weight[p]);
      reg_write(REG_MAX_WEIGHT, top);
      for (int i = 0; i < 3; i++) begin
        acct_write($urandom_range(PARTS - 1), CHURN_CLASSES[$urandom_range(3)],
                   REG_ACCOUNT_RESERVATION, $urandom_range(CHURN_RESERVATION), 1'b0);
      end
      churn_writes++;
      repeat ($urandom_range(200, 2000)) @(posedge clk);
    end
  endtask

  task automatic test_random_accounts();
    int unsigned part_vrfs[PARTS][$];
    int unsigned all_vrfs[$];
    int unsigned count = 150;
    tree_shape_t shape;
    void'($value$plusargs("COMMANDS=%d", count));
    start_test();
    tree_view_clear();
    u_mem.set_backpressure(70, 2, 24);
    for (int v = 0; v < 8 * PARTS; v++) begin
      int unsigned vrf = 8 * v + $urandom_range(7);
      int unsigned p = v % PARTS;
      if (p != 0) map_vrf(vrf, p, 1'b1);
      part_vrfs[p].push_back(vrf);
      all_vrfs.push_back(vrf);
    end
    gen.traffic_vrfs = all_vrfs;
    traffic_on = 1'b1;
    churn_on = 1'b1;
    churn_writes = 0;
    fork
      account_churn();
    join_none
    repeat (50) @(posedge clk);
    measure_start();
    random_commands(count, part_vrfs);
    wait_commands(400000);
    void'(measure_stop("full rate with commands and account writes"));
    lookup_targets("full rate with commands and account writes");
    churn_on = 1'b0;
    traffic_on = 1'b0;
    wait_lookups();
    status_report();
    note($sformatf("%0d rounds of weight and reservation writes", churn_writes));
    sweep(all_vrfs, 4);

    // Trees, word accounts and the usage of every partition
    foreach (all_vrfs[i]) begin
      check_tree(all_vrfs[i], FAM_V4, shape);
      check_tree(all_vrfs[i], FAM_V6, shape);
    end
    check_words("after the random run");
    for (int p = 0; p < PARTS; p++) begin
      foreach (CHURN_CLASSES[k]) begin
        int unsigned held = 0;
        for (int i = 0; i < part_vrfs[p].size(); i++) begin
          for (int f = 0; f < 2; f++) begin
            int id = model.table_id(part_vrfs[p][i], 1'(f));
            if (tree_words.exists(id)) held += tree_words[id][CHURN_CLASSES[k]].size();
          end
        end
        expect_used(p, CHURN_CLASSES[k], held, "after the random run");
      end
    end
  endtask

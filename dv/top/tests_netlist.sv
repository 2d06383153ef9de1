// ============================================================================
// tests_netlist.sv: one short test for the synthesized netlist
// ============================================================================

// ============================================================================
// Lookups, a moving insert, a delete and two injections
// ============================================================================

// Runs on the proof build, as RTL and as the netlist, so it is kept short.
// The fill leaves one free position in the pair, and the insert lands
// between two neighbouring rules away from it, so the gap has no free
// position and rules must move.
task automatic nl_ops(string name);
  int                  positions;
  int                  rid_of        [int];
  int                  free_pos = -1;
  int                  above = -1;
  int                  pos;
  int                  new_rid;
  int                  new_prio;
  int                  row;
  int                  slot;
  int                  stage;
  int                  word;
  bit           [23:0] addr;
  acl_rule             all           [$];
  acl_rule             target;
  acl_cmd_item         item;
  acl_err_event        e;

  er_begin();
  er_rid_next = 0;
  er_profile(ER_PROF_A, 0);
  positions = model.position_count(ER_PROF_A);
  er_fill(ER_PROF_A, positions - 1);
  new_rid = er_rid_next;

  env_set_line_rate();
  fork
    er_lookups();
    begin
      // positions of every rule, and the free one
      model.rules_of(ER_PROF_A, all);
      foreach (all[i]) begin
        er_pos_of(all[i].rid, pos);
        rid_of[pos] = all[i].rid;
      end
      for (int p = 0; p < positions; p++) if (!rid_of.exists(p)) free_pos = p;
      checks++;
      if (free_pos < 0 || rid_of.num() != positions - 1)
        env_fail($sformatf(
                 "%0d rules on %0d positions, no single free position", rid_of.num(), positions));

      // two neighbours with the free position on neither side of them
      for (int p = 0; p + 1 < positions && above < 0; p++) begin
        if (rid_of.exists(p) && rid_of.exists(p + 1)) above = p;
      end
      if (above < 0) env_fail("no two neighbouring rules");
      else begin
        acl_rule first = model.rid_rule[rid_of[above]];
        acl_rule second = model.rid_rule[rid_of[above+1]];
        new_prio = (int'(first.prio) + int'(second.prio)) / 2;
        $display("%s: free position %0d, insert of priority %0d between positions %0d and %0d",
                 name, free_pos, new_prio, above, above + 1);

        // insert with moves
        env_cmd_start(er_insert_cmd(new_rid, ER_PROF_A, new_prio, $urandom()), item);
        rv_status("insert between neighbours", item, ST_OK);
        if (item.cpl_seen) begin
          int moves = item.cpl_beats[0][CPL_MOVES_LSB+:8];
          $display("%s: insert of rule %0d made %0d moves in %0d cycles", name, new_rid, moves,
                   item.cpl_first_valid - item.first_beat);
          checks++;
          if (moves == 0) env_fail("insert into a gap with no free position reported no move");
        end

        // delete of the rule above the new one
        rv_command("delete", rnd_simple_cmd(OP_DELETE, first.rid), ST_OK);
      end
      env_idle(200);

      // array word of one stage that a rule reads
      model.rules_of(ER_PROF_A, all);
      target = all[rnd_pick(all.size())];
      er_pos_of(target.rid, pos);
      row   = pos / SLOTS;
      slot  = pos % SLOTS;
      stage = $urandom_range(STAGES - 1, 0);
      word  = er_nibble(target, stage);
      addr  = er_array_addr(row, stage, word);
      er_rules_reading(ER_PROF_A, stage, word, er_targets);
      $display("%s: rule %0d at row %0d slot %0d, stage %0d word %0d", name, target.rid, row, slot,
               stage, word);

      // single-bit error: no result changes
      er_inject("single-bit error", ET_ARRAY, addr, slot, slot, 1, e);
      er_wait_counts("single-bit error", 3 * ER_SCRUB_IVL + 4000);
      env_idle(500);
      er_check_counts("single-bit error");

      // double-bit error: flagged, then rebuilt
      er_inject("double-bit error", ET_ARRAY, addr, slot, (slot + 1) % SLOTS, 2, e);
      er.reach_word(e, row, stage, word);
      er_wait_flag(e);
      er_wait_clean(e);
      er_wait_counts("double-bit error", 3 * ER_SCRUB_IVL + 4000);
      env_idle(500);
      er_check_counts("double-bit error");
      er_stop = 1'b1;
    end
  join
  env_drain();
  er_expect_idle_repair(name);
  er_readback();
  er_finish(name);
endtask

// ============================================================================
// Dispatcher
// ============================================================================

task automatic netlist_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "netlist_ops": nl_ops(name);
    default:       known = 1'b0;
  endcase
endtask

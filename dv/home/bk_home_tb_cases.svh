  // replay of the protocol model's counterexamples

  string case_seen[$];
  bit    case_recording;
  logic [BKH_LINE_W-1:0] case_txn_line[AGENTS][int];
  logic [BKH_LINE_W-1:0] case_snoop_line[AGENTS][int];

  typedef string case_words_t[$];

  function automatic case_words_t case_split(input string text);
    case_words_t words;
    string word = "";
    for (int i = 0; i < text.len(); i++) begin
      byte c = text[i];
      if (c == 8'h20 || c == 8'h09 || c == 8'h0a || c == 8'h0d) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else word = {word, string'(c)};
    end
    if (word.len() > 0) words.push_back(word);
    return words;
  endfunction

  function automatic string case_field(input case_words_t words, input string key);
    foreach (words[i]) begin
      int at = -1;
      for (int c = 0; c < words[i].len(); c++)
        if (words[i][c] == "=") begin
          at = c;
          break;
        end
      if (at > 0 && words[i].substr(0, at - 1) == key) return words[i].substr(at + 1, words[i].len() - 1);
    end
    return "";
  endfunction

  // The cases run on a filter of one way. tb_home_small has two, so A, B and a filler line F
  // are placed in one set and F is kept in the second way. A flip takes a whole 16-line page,
  // which holds no two lines of a set, so in a flip case A is moved into B's page and no
  // longer shares B's set (neither flip case needs that collision).
  bit case_flips;

  function automatic logic [BKH_LINE_W-1:0] case_line(input int base, input string name);
    case (name)
      "A": return window_line(case_flips ? base + CFG.sf_sets + 1 : base);
      "B": return window_line(base + CFG.sf_sets);
      "F": return window_line(base + 2 * CFG.sf_sets);
      default: return '0;
    endcase
  endfunction

  function automatic string case_line_name(input int base, input logic [BKH_LINE_W-1:0] line);
    if (line == case_line(base, "A")) return "A";
    if (line == case_line(base, "B")) return "B";
    if (line == case_line(base, "F")) return "F";
    return $sformatf("%h", line);
  endfunction

  int case_base;

  // what the home sends, one entry a sector
  for (genvar a = 0; a < AGENTS; a++) begin : case_watch
    always @(posedge clk) if (rst_n && case_recording) begin
      if (agt_req_valid[a] && agt_req_ready[a] && agt_req[a].last)
        case_txn_line[a][int'(agt_req[a].txn)] = agt_req[a].line;
      if (agt_rsp_valid[a] && agt_rsp_ready[a] && agt_rsp[a].last) begin
        string line;
        line = case_txn_line[a].exists(int'(agt_rsp[a].txn)) ?
            case_line_name(case_base, case_txn_line[a][int'(agt_rsp[a].txn)]) : "?";
        if (agt_rsp[a].op == BKH_RSP_WB_ACK) case_seen.push_back($sformatf("wb_ack agent=%0d line=%s", a, line));
        else
          for (int s = 0; s < 4; s++)
            if (agt_rsp[a].granted[s])
              case_seen.push_back($sformatf("grant agent=%0d line=%s sector=%0d excl=%0d data=%0d status=%s", a,
                                            line, s, agt_rsp[a].excl[s], agt_rsp[a].datamask[s],
                                            agt_rsp[a].status == BKH_ERR ? "err" : "ok"));
      end
      if (agt_snp_valid[a] && agt_snp_ready[a]) case_snoop_line[a][int'(agt_snp[a].id)] = agt_snp[a].line;
      if (agt_srsp_valid[a] && agt_srsp_ready[a] && agt_srsp[a].last && agt_srsp[a].op == BKH_SRSP_SNOOP)
        for (int s = 0; s < 4; s++)
          if (agt_srsp[a].mask[s])
            case_seen.push_back($sformatf("snoop_response agent=%0d line=%s sector=%0d state=%s data=%0d wbpend=%0d",
                                          a, case_snoop_line[a].exists(int'(agt_srsp[a].id)) ?
                                          case_line_name(case_base, case_snoop_line[a][int'(agt_srsp[a].id)]) : "?",
                                          s, agt_srsp[a].kept_s[s] ? "s" : "i", agt_srsp[a].datamask[s],
                                          agt_srsp[a].wbpend[s]));
      if (agt_snp_valid[a] && agt_snp_ready[a])
        for (int s = 0; s < 4; s++)
          if (agt_snp[a].mask[s])
            case_seen.push_back($sformatf("snoop agent=%0d op=%s line=%s sector=%0d", a,
                                          agt_snp[a].op == BKH_SNP_INV ? "inv" : "shared",
                                          case_line_name(case_base, agt_snp[a].line), s));
    end
  end

  always @(posedge clk) if (rst_n && case_recording) begin
    if (axi_ar_valid && axi_ar_ready)
      for (int s = 0; s <= int'(axi_ar.len); s++)
        case_seen.push_back($sformatf("read line=%s sector=%0d", case_line_name(case_base, axi_ar.addr[BKH_ADDR_W-1:8]),
                                      int'(axi_ar.addr[7:6]) + s));
    if (axi_aw_valid && axi_aw_ready)
      for (int s = 0; s <= int'(axi_aw.len); s++)
        case_seen.push_back($sformatf("write line=%s sector=%0d", case_line_name(case_base, axi_aw.addr[BKH_ADDR_W-1:8]),
                                      int'(axi_aw.addr[7:6]) + s));
  end

  function automatic bkh_req_op_e case_op(input string name, output bit known);
    known = 1;
    case (name)
      "rd_shared": return BKH_REQ_RD_SHARED;
      "rd_own": return BKH_REQ_RD_OWN;
      "upgrade", "upgrade_nodata": return BKH_REQ_UPGRADE;
      "writeback": return BKH_REQ_WRITEBACK;
      default: known = 0;
    endcase
    return BKH_REQ_RD_SHARED;
  endfunction

  // one event a sector, in the form the monitor writes it
  function automatic string case_expected(input case_words_t words, output bit known);
    string kind = words.size() > 1 ? words[1] : "";
    string agent = case_field(words, "agent");
    string line = case_field(words, "line");
    string sector = case_field(words, "sector");
    known = 1;
    case (kind)
      "read", "write": return $sformatf("%s line=%s sector=%s", kind, line, sector);
      "snoop": return $sformatf("snoop agent=%s op=%s line=%s sector=%s", agent, case_field(words, "op"), line, sector);
      "grant":
        return $sformatf("grant agent=%s line=%s sector=%s excl=%s data=%s status=%s", agent, line, sector,
                         case_field(words, "excl"), case_field(words, "data"), case_field(words, "status"));
      "wb_ack": return $sformatf("wb_ack agent=%s line=%s", agent, line);
      default: known = 0;
    endcase
    return "";
  endfunction

  function automatic int case_count(input string prefix);
    int count = 0;
    foreach (case_seen[i]) if (case_seen[i].len() >= prefix.len() && case_seen[i].substr(0, prefix.len() - 1) == prefix)
      count++;
    return count;
  endfunction

  task automatic case_reset();
    idle_agents();
    window_state = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    bkh_ref_reset();
    for (int a = 0; a < AGENTS; a++) commands[a].delete();
    @(negedge clk) rst_n = 1'b1;
    wait_init();
    set_window();
  endtask

  task automatic replay_case(input string root, input string name, input int index);
    int file;
    string text;
    case_words_t lines[$];
    string expected[$];
    string reads_expected[string];
    string writes_expected[string];
    string grants_expected[string];
    int checks_before = test_checks;
    int failures_before = test_failures;
    int no_error = 0;
    command_t held[2][$];
    bit flipping[2] = '{0, 0};

    file = $fopen({root, "/dv/tests/cases/", name}, "r");
    if (file == 0) begin
      expect_that(0, $sformatf("case %s cannot be opened", name));
      return;
    end
    while ($fgets(text, file)) begin
      case_words_t words = case_split(text);
      if (words.size() > 0 && words[0][0] != 8'h23) lines.push_back(words);
    end
    $fclose(file);
    expect_that(lines.size() > 0 && lines[0][0] == "config", $sformatf("case %s has no config line", name));
    if (case_field(lines[0], "filter_ways") != "1" || case_field(lines[0], "agents") != "2")
      expect_that(0, $sformatf("case %s: config %p not reproduced by this bench", name, lines[0]));

    // a reset between cases leaves the filter empty
    case_reset();
    case_base = 64 * (index + 1);
    case_seen.delete();
    foreach (case_txn_line[a]) case_txn_line[a].delete();
    foreach (case_snoop_line[a]) case_snoop_line[a].delete();
    case_flips = 0;
    foreach (lines[n]) if (lines[n][0] == "agent" && lines[n].size() > 1 && lines[n][1] == "flip") case_flips = 1;
    case_recording = 1;

    // slow memory, so the case's other requests are taken while a read or write is open
    mem_knobs = plain_memory();
    mem_knobs.read_min = 40;
    mem_knobs.read_max = 40;
    mem_knobs.write_min = 120;
    mem_knobs.write_max = 120;
    for (int a = 0; a < AGENTS; a++) begin
      knobs[a] = quiet_agent();
      knobs[a].victim_delay = 0;
      knobs[a].snoop_delay = 8;
      knobs[a].flip_hold = 400;
    end

    // agent 2 keeps the filler's grant waiting, so its open transaction pins the set's second
    // way and A and B collide in one way as in the case
    knobs[2].rsp_stall = 100;
    order(2, CMD_REQUEST, case_line(case_base, "F"), 4'b0001, BKH_REQ_RD_SHARED);
    begin
      longint at;
      wait_request(2, BKH_REQ_RD_SHARED, at);
    end
    repeat (200) @(posedge clk);
    case_seen.delete();

    foreach (lines[n]) begin
      case_words_t words = lines[n];
      string group = words[0];
      string what = words.size() > 1 ? words[1] : "";
      int agent = case_field(words, "agent").atoi();
      string line_name = case_field(words, "line");
      logic [BKH_LINE_W-1:0] line = case_line(case_base, line_name);
      string sector = case_field(words, "sector");
      bit known = 1;
      if (sector == "") sector = case_field(words, "sectors");
      if (n == 0) continue;
      if (group != "config" && (line_name != "" && line == '0 || agent < 0 || agent > 1)) known = 0;

      case (group)
        "agent":
          case (what)
            "request": begin
              bkh_req_op_e op = case_op(case_field(words, "op"), known);
              // a request is sent when the case's home takes it, so the home sees the case's order;
              // a write-back leaves at once, and the no-data upgrades of a flip come with the flip
              command_t command;
              command.kind = CMD_REQUEST;
              command.op = op;
              command.line = line;
              command.mask = 4'b0001 << sector.atoi();
              if (op == BKH_REQ_WRITEBACK) begin
                order(agent, CMD_WRITEBACK, line, command.mask);
                // the agent's channel holds a write-back that a snoop must find still pending
                for (int later = n + 1; later < lines.size(); later++) begin
                  if (lines[later][0] == "home" && lines[later][1] == "take" &&
                      case_field(lines[later], "agent").atoi() == agent) break;
                  if (lines[later][1] == "snoop_response" && case_field(lines[later], "wbpend") == "1" &&
                      case_field(lines[later], "agent").atoi() == agent)
                    knobs[agent].req_gap = 100;
                end
              end
              else if (!(flipping[agent] && case_field(words, "op") == "upgrade_nodata")) held[agent].push_back(command);
            end
            "evict": begin
              // a write-back that follows carries the eviction, a clean line is dropped
              bit writeback = n + 1 < lines.size() && case_field(lines[n + 1], "op") == "writeback";
              if (!writeback) order(agent, CMD_DROP, line, 4'b1111);
            end
            "flip": begin
              command_t command;
              command.kind = CMD_FLIP;
              command.line = case_line(case_base, "A");
              command.mask = 4'hf;
              command.op = BKH_REQ_UPGRADE;
              if (case_field(words, "bias") == "device") begin
                held[agent].push_back(command);
                flipping[agent] = 1;
              end else known = 0;
            end
            // the bench agent stores, acknowledges and answers snoops from its own state, and its
            // answer must be the case's
            "store", "compack": ;
            "snoop_response":
              expected.push_back($sformatf("snoop_response agent=%0d line=%s sector=%s state=%s data=%s wbpend=%s", agent,
                                           line_name, sector, case_field(words, "state"), case_field(words, "data"),
                                           case_field(words, "wbpend")));
            default: known = 0;
          endcase
        // the home takes messages, and memory answers, in their own time
        "home": begin
          known = what == "take" || what == "take_srsp";
          if (what == "take" && knobs[agent].req_gap != 0) begin
            knobs[agent].req_gap = 0;
            for (int wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
              @(posedge clk);
              if (agt_req_valid[agent] && agt_req_ready[agent] && agt_req[agent].last) break;
            end
          end else if (what == "take" && held[agent].size() > 0) begin
            command_t command = held[agent].pop_front();
            order(agent, command.kind, command.line, command.mask, command.op);
            for (int wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
              @(posedge clk);
              if (agt_req_valid[agent] && agt_req_ready[agent] && agt_req[agent].last) break;
            end
          end
        end
        "memory": known = what == "read_data" || what == "write_response";
        "expect": begin
          string event_text = case_expected(words, known);
          expected.push_back(event_text);
          if (what == "read") reads_expected[$sformatf("%s %s", line_name, sector)] = "";
          if (what == "write") writes_expected[$sformatf("%s %s", line_name, sector)] = "";
          if (what == "grant") grants_expected[$sformatf("%0d %s %s", agent, line_name, sector)] = "";
        end
        "check":
          case (what)
            "no_read": reads_expected[$sformatf("%s %s", line_name, sector)] = "";
            "no_write": writes_expected[$sformatf("%s %s", line_name, sector)] = "";
            "no_grant": grants_expected[$sformatf("%0d %s %s", agent, line_name, sector)] = "";
            "no_error": no_error = 1;
            // data values are checked by the reference model, the end of traffic by wait_quiet
            "memory", "grant", "done", "bias": ;
            default: known = 0;
          endcase
        default: known = 0;
      endcase
      if (!known) expect_that(0, $sformatf("case %s: cannot replay '%p'", name, words));
      repeat (6) @(posedge clk);
    end

    for (int a = 0; a < 2; a++)
      while (held[a].size() > 0) begin
        command_t command = held[a].pop_front();
        order(a, command.kind, command.line, command.mask, command.op);
      end
    wait_agent(0);
    wait_agent(1);
    knobs[2].rsp_stall = 0;
    wait_agent(2);
    case_recording = 0;

    // every expected event seen once, and no extra read or grant where the case counts them
    foreach (expected[e]) begin
      int found = -1;
      foreach (case_seen[i]) if (case_seen[i] == expected[e]) begin
        found = i;
        break;
      end
      expect_that(found >= 0, $sformatf("case %s: expected '%s' not seen", name, expected[e]));
      if (found >= 0) case_seen.delete(found);
    end
    foreach (reads_expected[key]) begin
      string line_name;
      int sector;
      void'($sscanf(key, "%s %d", line_name, sector));
      expect_that(case_count($sformatf("read line=%s sector=%0d", line_name, sector)) == 0,
                  $sformatf("case %s: more reads of %s sector %0d than the case has", name, line_name, sector));
    end
    foreach (writes_expected[key]) begin
      string line_name;
      int sector;
      void'($sscanf(key, "%s %d", line_name, sector));
      expect_that(case_count($sformatf("write line=%s sector=%0d", line_name, sector)) == 0,
                  $sformatf("case %s: more writes of %s sector %0d than the case has", name, line_name, sector));
    end
    foreach (grants_expected[key]) begin
      int agent;
      string line_name;
      int sector;
      void'($sscanf(key, "%d %s %d", agent, line_name, sector));
      expect_that(case_count($sformatf("grant agent=%0d line=%s sector=%0d ", agent, line_name, sector)) == 0,
                  $sformatf("case %s: more grants to agent %0d for %s sector %0d than the case has", name, agent,
                            line_name, sector));
    end
    if (no_error) begin
      logic [31:0] status;
      logic [31:0] count;
      read_errors(status, count);
      expect_that(count == 0, $sformatf("case %s: ERR_COUNT %0d (status %h)", name, count, status));
    end

    expect_that(expected.size() > 0, $sformatf("case %s: nothing expected", name));
    foreach (case_seen[i]) $display("%s: %s left over '%s'", test_name, name, case_seen[i]);
    $display("%s: %s %0d checks, %0s", test_name, name, test_checks - checks_before,
             test_failures == failures_before ? "pass" : "FAIL");
  endtask

  task automatic test_cases();
    string root;
    string list;
    string names[$];
    string name = "";
    if (!$value$plusargs("root=%s", root)) $fatal(1, "%s: +root= not given", test_name);
    if (!$value$plusargs("cases=%s", list)) list = "";
    for (int i = 0; i <= list.len(); i++)
      if (i == list.len() || list[i] == ",") begin
        if (name.len() > 0) names.push_back(name);
        name = "";
      end else name = {name, string'(list[i])};
    expect_that(names.size() > 0, "no case file given");
    foreach (names[i]) replay_case(root, names[i], i);
    // error grants are counted in ERR_COUNT, and every reset clears the counters
    expected_errors = -1;
    check_counters = 0;
  endtask

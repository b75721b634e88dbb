// Directed cases of the receive path: tokens inside packets, token headers without eop, early and
// late eop next to tokens, and a link that falls in each receive state, included in tb_top

  // Raw flits

  function automatic flit_t raw_flit(flit_data_t data, bit sop, bit eop);
    flit_t f;
    f = '0;
    f.valid = 1'b1;
    f.sop = sop;
    f.eop = eop;
    f.data = data;
    return f;
  endfunction

  function automatic flit_data_t token_data(kind_e kind, int unsigned vl, int unsigned epoch,
                                            int unsigned length = MIN_PKT_BYTES);
    hdr_t h;
    flit_data_t d;
    h = '0;
    h.kind = kind;
    h.vl = vl_t'(vl);
    h.length = len_t'(length);
    h.epoch = epoch_t'(epoch);
    d = '0;
    d[HDR_W-1:0] = h;
    return d;
  endfunction

  function automatic void raw_token(int unsigned p, kind_e kind, int unsigned vl,
                                    int unsigned epoch, int unsigned length = MIN_PKT_BYTES);
    env.links[p].raw_flits.push_back(raw_flit(token_data(kind, vl, epoch, length), 1'b1, 1'b1));
  endfunction

  // Flits from first up to but not including last of packet k, eop on the final one if asked.
  // Flits past the packet's length carry random data.
  function automatic void raw_flits_of(int unsigned p, gd_packet k, int unsigned first,
                                       int unsigned last, bit eop);
    for (int unsigned i = first; i < last; i++)
      env.links[p].raw_flits.push_back(raw_flit(k.flit(i), i == 0, eop && i == last - 1));
  endfunction

  // Charge and scoreboard entry of a raw data packet, as the NIC's own sender makes them
  function automatic void raw_sent(int unsigned p, gd_packet k, int unsigned arrive);
    k.send_flits = arrive;
    env.links[p].out[k.vl] += int'(k.charge());
    env.sb.sent(k);
  endfunction

  function automatic void raw_stray(int unsigned p, bit eop);
    env.links[p].raw_flits.push_back(raw_flit(flit_data_t'({FLIT_BYTES / 4{$urandom}}), 1'b0, eop));
  endfunction

  task automatic wait_raw(int unsigned p);
    int unsigned n;
    n = 0;
    while (env.links[p].raw_flits.size() > 0 && n < 10000) begin
      step(1);
      n++;
    end
    gd_log::check(env.links[p].raw_flits.size() == 0, $sformatf("port %0d raw flits not sent", p));
  endtask

  // Unicast packet of port p on VL 0 (SL 0) for output o under the current function
  function automatic gd_packet rx_packet(int unsigned p, int unsigned o, int unsigned length,
                                         int unsigned sl = 0);
    int d;
    d = dst_to(env.fw.cur_epoch, o);
    gd_log::check(d >= 0, $sformatf("function %0d has no destination on port %0d",
                                    env.fw.cur_epoch, o));
    return directed(p, length, (d < 0) ? 0 : d, sl);
  endfunction

  task automatic check_counter(logic [15:0] addr, int unsigned want, string name);
    logic [31:0] value;
    env.fw.read(addr, value);
    gd_log::check(value == want, $sformatf("%s %0d, expected %0d", name, value, want));
  endtask

  function automatic bit vl_field_spare();
    return NUM_VLS < (1 << $bits(vl_t));
  endfunction

  // Reconfiguration token of the next epoch inside a packet of its own VL while IDLE, which starts
  // the reconfiguration and counts after the packet, then a start token inside a packet of
  // another VL. Both tokens carry a length field that the switch must ignore.
  task automatic test_rx_token_in_packet();
    bit done;
    int unsigned p;
    int unsigned q;
    int unsigned e;
    gd_packet k;
    p = 1;
    q = 2 % NUM_PORTS;
    start_switch(1024, NUM_VLS, 3);

    // Token of VL 0 between flits 2 and 3 of a VL 0 packet
    e = env.fw.cur_epoch + 1;
    env.fw.prepare_reconf();
    k = rx_packet(p, (p + 1) % NUM_PORTS, 4 * FLIT_BYTES);
    raw_sent(p, k, k.num_flits());
    env.links[p].epoch = e;
    raw_flits_of(p, k, 0, 2, 0);
    raw_token(p, KIND_TOKEN, 0, e, (1 << LEN_W) - 1);
    raw_flits_of(p, k, 2, k.num_flits(), 1);
    env.links[p].token_credit[0] = 0;
    env.sb.token_in(p, 0, e, env.now);
    wait_raw(p);
    for (int v = 1; v < NUM_VLS; v++) env.links[p].push(gd_packet::token(KIND_TOKEN, vl_t'(v),
                                                                         epoch_t'(e)));
    env.fw.wait_done(200000, done);
    gd_log::check(done, "reconfiguration started by a token inside a packet did not finish");
    step(500);
    for (int o = 0; o < NUM_PORTS; o++)
      for (int v = 0; v < NUM_VLS; v++)
        gd_log::check(env.sb.chan_epoch[o][v] == int'(e), $sformatf(
                      "port %0d vl%0d got no token of epoch %0d", o, v, e));

    // Start token between flits 1 and 2 of a packet on the top VL
    e = env.fw.cur_epoch + 1;
    env.fw.prepare_reconf();
    k = rx_packet(q, (q + 1) % NUM_PORTS, 3 * FLIT_BYTES + 7, NUM_VLS - 1);
    raw_sent(q, k, k.num_flits());
    raw_flits_of(q, k, 0, 1, 0);
    raw_token(q, KIND_START, 0, e, 0);
    raw_flits_of(q, k, 1, k.num_flits(), 1);
    env.fw.wait_done(200000, done);
    gd_log::check(done, "reconfiguration started by a start token inside a packet did not finish");
    step(500);
    for (int o = 0; o < NUM_PORTS; o++)
      gd_log::check(env.sb.start_epoch[o] == int'(e), $sformatf(
                    "port %0d sent no start token of epoch %0d", o, e));

    traffic(30, MIN_PKT_BYTES, 600, 10);
    step(1500);
    drain(100000);
    final_checks('0);
    check_no_drops();
    check_counter(REG_CNT_RECONF_DONE, 2, "CNT_RECONF_DONE");
  endtask

  // Reconfiguration tokens that must be discarded and counted as TOKEN_EPOCH: a wrong epoch
  // inside a packet of its own VL, the current epoch, a VL field past the build's VLs, and a
  // wrong epoch while ACTIVE. The packet around one arrives whole. Each discarded token on a VL
  // of the build takes the NIC's token credit and gets it back at once, so the NIC's own token of
  // the reconfiguration that runs meanwhile waits for that return, and the reconfiguration
  // finishes only if it comes.
  task automatic test_rx_token_discard();
    bit done;
    int unsigned p;
    int unsigned c;
    gd_packet k;
    p = 1;
    start_switch(1024, NUM_VLS, 3);
    c = env.fw.cur_epoch;

    k = rx_packet(p, 0, 3 * FLIT_BYTES);
    raw_sent(p, k, k.num_flits());
    raw_flits_of(p, k, 0, 1, 0);
    raw_token(p, KIND_TOKEN, 0, c + 3);
    env.links[p].token_credit[0] = 0;
    raw_flits_of(p, k, 1, k.num_flits(), 1);
    env.sb.want_cause[p][CAUSE_TOKEN_EPOCH]++;
    wait_raw(p);
    step(200);
    gd_log::check(env.links[p].token_credit[0], "token credit of a discarded token not returned");

    raw_token(p, KIND_TOKEN, NUM_VLS - 1, c);
    env.links[p].token_credit[NUM_VLS-1] = 0;
    env.sb.want_cause[p][CAUSE_TOKEN_EPOCH]++;
    if (vl_field_spare()) begin
      raw_token(p, KIND_TOKEN, NUM_VLS, c + 1);
      env.sb.want_cause[p][CAUSE_TOKEN_EPOCH]++;
    end
    wait_raw(p);
    step(200);
    check_active(0, "after discarded tokens");
    gd_log::check(env.links[p].token_credit[NUM_VLS-1],
                  "token credit of a token of the current epoch not returned");

    env.fw.prepare_reconf();
    env.links[p].token_credit[0] = 0;
    env.fw.start_reconf();
    raw_token(p, KIND_TOKEN, 0, c + 2);
    env.sb.want_cause[p][CAUSE_TOKEN_EPOCH]++;
    env.fw.wait_done(200000, done);
    gd_log::check(done, "reconfiguration with a discarded token did not finish");

    // A token of the next epoch on a VL that is not active starts the reconfiguration, which
    // then finishes without a token on that VL, and its credit comes back at once since no input
    // channel takes it
    env.fw.set_config(1024, NUM_VLS - 1, reserve_for(1024), VL_CAP_DEFAULT);
    env.fw.prepare_reconf();
    raw_token(p, KIND_TOKEN, NUM_VLS - 1, env.fw.cur_epoch + 1);
    env.links[p].token_credit[NUM_VLS-1] = 0;
    env.fw.wait_done(200000, done);
    gd_log::check(done, "reconfiguration started by a token on an inactive VL did not finish");
    step(200);
    gd_log::check(env.links[p].token_credit[NUM_VLS-1],
                  "token credit of a token on an inactive VL not returned");
    env.fw.set_config(1024, NUM_VLS, reserve_for(1024), VL_CAP_DEFAULT);

    drain(100000);
    final_checks('0);
    check_model_causes();
    check_counter(REG_CNT_RECONF_DONE, 2, "CNT_RECONF_DONE");
  endtask

  // Token headers without eop. Outside a packet the token counts and the flits up to its eop are
  // ignored. Inside a packet it closes that packet as EARLY_EOP and is not a token.
  task automatic test_rx_token_open();
    bit done;
    int unsigned p;
    int unsigned e;
    gd_packet k;
    p = 1;
    start_switch(1024, NUM_VLS, 2);
    e = env.fw.cur_epoch + 1;
    env.fw.prepare_reconf();

    // Inside a packet: not a token, so the switch stays IDLE
    k = rx_packet(p, 0, 4 * FLIT_BYTES);
    raw_sent(p, k, 2);
    raw_flits_of(p, k, 0, 2, 0);
    env.links[p].raw_flits.push_back(raw_flit(token_data(KIND_TOKEN, 0, e), 1'b1, 1'b0));
    raw_stray(p, 1'b1);
    raw_flits_of(p, k, 2, k.num_flits(), 1);
    env.sb.want_cause[p][CAUSE_EARLY_EOP]++;
    k = rx_packet(p, 2 % NUM_PORTS, 3 * FLIT_BYTES, NUM_VLS - 1);
    raw_sent(p, k, 1);
    raw_flits_of(p, k, 0, 1, 0);
    env.links[p].raw_flits.push_back(raw_flit(token_data(KIND_START, 0, e), 1'b1, 1'b0));
    raw_stray(p, 1'b0);
    raw_flits_of(p, k, 1, k.num_flits(), 1);
    env.sb.want_cause[p][CAUSE_EARLY_EOP]++;
    wait_raw(p);
    step(200);
    check_active(0, "after token headers inside a packet");

    // Outside a packet: the start token counts, the three flits behind it are skipped
    raw_stray(p, 1'b1);
    env.links[p].raw_flits.push_back(raw_flit(token_data(KIND_START, 0, e), 1'b1, 1'b0));
    raw_stray(p, 1'b0);
    raw_stray(p, 1'b0);
    raw_stray(p, 1'b1);
    env.fw.wait_done(200000, done);
    gd_log::check(done, "start token header without eop did not start a reconfiguration");

    traffic(30, MIN_PKT_BYTES, 600, 10);
    step(1500);
    drain(100000);
    final_checks('0);
    check_model_causes();
    check_counter(REG_CNT_RECONF_DONE, 1, "CNT_RECONF_DONE");
  endtask

  // Data packets with eop early, late or missing next to start tokens of the current epoch, which
  // are duplicates and change nothing, and a data header in an open or overlong packet
  task automatic test_rx_eop_token();
    int unsigned p;
    int unsigned c;
    int unsigned dups;
    gd_packet k;
    gd_packet n;
    p = 1;
    start_switch(1024, NUM_VLS, 1);
    c = env.fw.cur_epoch;
    dups = 0;

    // Token, then eop one flit early
    k = rx_packet(p, 0, 4 * FLIT_BYTES);
    raw_sent(p, k, 3);
    raw_flits_of(p, k, 0, 2, 0);
    raw_token(p, KIND_START, 0, c);
    raw_flits_of(p, k, 2, 3, 1);
    env.sb.want_cause[p][CAUSE_EARLY_EOP]++;
    dups++;

    // Early eop, then a token
    k = rx_packet(p, 2 % NUM_PORTS, 3 * FLIT_BYTES);
    raw_sent(p, k, 2);
    raw_flits_of(p, k, 0, 2, 1);
    raw_token(p, KIND_START, 0, c);
    env.sb.want_cause[p][CAUSE_EARLY_EOP]++;
    dups++;

    // Length reached, token, then the late eop
    k = rx_packet(p, 0, 2 * FLIT_BYTES - 5);
    raw_sent(p, k, k.num_flits());
    raw_flits_of(p, k, 0, 2, 0);
    raw_token(p, KIND_START, 0, c);
    raw_stray(p, 1'b1);
    env.sb.want_cause[p][CAUSE_LATE_EOP]++;
    dups++;

    // One-flit packet without eop, token, then the late eop
    k = rx_packet(p, 3 % NUM_PORTS, MIN_PKT_BYTES + 9);
    raw_sent(p, k, 1);
    raw_flits_of(p, k, 0, 1, 0);
    raw_token(p, KIND_START, 0, c);
    raw_stray(p, 1'b0);
    raw_stray(p, 1'b1);
    env.sb.want_cause[p][CAUSE_LATE_EOP]++;
    dups++;

    // Length reached without eop, then the next packet's header, which is taken
    k = rx_packet(p, 0, 2 * FLIT_BYTES);
    raw_sent(p, k, 2);
    raw_flits_of(p, k, 0, 3, 0);
    n = rx_packet(p, 2 % NUM_PORTS, 2 * FLIT_BYTES + 1);
    raw_sent(p, n, n.num_flits());
    raw_flits_of(p, n, 0, n.num_flits(), 1);
    env.sb.want_cause[p][CAUSE_LATE_EOP]++;

    // Eop on the header of a three-flit packet, then a stray flit
    k = rx_packet(p, 0, 3 * FLIT_BYTES);
    raw_sent(p, k, 1);
    raw_flits_of(p, k, 0, 1, 1);
    raw_stray(p, 1'b1);
    env.sb.want_cause[p][CAUSE_EARLY_EOP]++;

    // A header inside an open packet: the open one is cut, the new one dropped as MTU
    k = rx_packet(p, 0, 3 * FLIT_BYTES);
    raw_sent(p, k, 2);
    raw_flits_of(p, k, 0, 2, 0);
    n = rx_packet(p, 0, 3 * FLIT_BYTES);
    n.expect_drop = 1;
    raw_sent(p, n, n.num_flits());
    raw_flits_of(p, n, 0, n.num_flits(), 1);
    env.sb.want_cause[p][CAUSE_EARLY_EOP]++;
    env.sb.want_cause[p][CAUSE_MTU]++;

    // A data VL past the build's VLs: MTU with no return, so nothing is charged
    if (vl_field_spare()) begin
      k = rx_packet(p, 0, 2 * FLIT_BYTES);
      k.vl = vl_t'(NUM_VLS);
      k.build();
      raw_flits_of(p, k, 0, 2, 1);
      env.sb.want_cause[p][CAUSE_MTU]++;
    end

    // The link is still in step: a packet sent by the NIC's own sender goes through
    env.links[p].push(rx_packet(p, 0, 3 * FLIT_BYTES));
    wait_raw(p);
    drain(100000);
    final_checks('0);
    check_model_causes();
    check_counter(REG_CNT_START_DUP, dups, "CNT_START_DUP");
    check_active(0, "after duplicate start tokens");
  endtask

  // The link falls in each receive state: between packets, after a header, in the payload,
  // after the length is reached without eop, in a dropped packet, after a token header without
  // eop and right after a token inside a packet. Only a packet cut short counts LINK_TRUNC.
  task automatic test_rx_link_fall();
    int unsigned p;
    int unsigned o;
    int unsigned c;
    gd_packet k;
    p = 1;
    o = 0;
    start_switch(1024, NUM_VLS, 1);
    c = env.fw.cur_epoch;

    for (int state = 0; state < 8; state++) begin
      case (state)
        0: begin
          k = rx_packet(p, o, 3 * FLIT_BYTES);
          raw_sent(p, k, 3);
          raw_flits_of(p, k, 0, 3, 1);
        end
        1: begin
          k = rx_packet(p, o, 3 * FLIT_BYTES);
          raw_sent(p, k, 1);
          raw_flits_of(p, k, 0, 1, 0);
          env.sb.want_cause[p][CAUSE_LINK_TRUNC]++;
        end
        2: begin
          k = rx_packet(p, o, 5 * FLIT_BYTES - 3);
          raw_sent(p, k, 3);
          raw_flits_of(p, k, 0, 3, 0);
          env.sb.want_cause[p][CAUSE_LINK_TRUNC]++;
        end
        3: begin
          k = rx_packet(p, o, 2 * FLIT_BYTES);
          raw_sent(p, k, 2);
          raw_flits_of(p, k, 0, 3, 0);
          env.sb.want_cause[p][CAUSE_LATE_EOP]++;
        end
        4: begin
          k = rx_packet(p, o, MIN_PKT_BYTES + 1);
          raw_sent(p, k, 1);
          raw_flits_of(p, k, 0, 1, 0);
          env.sb.want_cause[p][CAUSE_LATE_EOP]++;
        end
        5: begin
          k = rx_packet(p, o, 1024 + MIN_PKT_BYTES + 1);
          k.expect_drop = 1;
          raw_sent(p, k, 3);
          raw_flits_of(p, k, 0, 3, 0);
          env.sb.want_cause[p][CAUSE_MTU]++;
        end
        6: begin
          env.links[p].raw_flits.push_back(raw_flit(token_data(KIND_TOKEN, 0, c + 4), 1'b1,
                                                    1'b0));
          raw_stray(p, 1'b0);
          env.sb.want_cause[p][CAUSE_TOKEN_EPOCH]++;
        end
        default: begin
          k = rx_packet(p, o, 4 * FLIT_BYTES);
          raw_sent(p, k, 2);
          raw_flits_of(p, k, 0, 2, 0);
          raw_token(p, KIND_START, 0, c);
          env.sb.want_cause[p][CAUSE_LINK_TRUNC]++;
        end
      endcase

      // Down in the cycle after the last raw flit, then back
      wait_raw(p);
      env.links[p].enable = 0;
      env.sb.output_down(p);
      bounce_wait(p, 0);
      step(40);
      bounce_wait(p, 1);
      env.sb.output_up(p);
      step(200);
    end

    env.links[p].push(rx_packet(p, o, 3 * FLIT_BYTES));
    traffic(30, MIN_PKT_BYTES, 600, 10);
    step(1500);
    drain(100000);
    final_checks('0);
    check_model_causes();
    check_counter(REG_CNT_START_DUP, 1, "CNT_START_DUP");
  endtask

  task automatic rx_cases(string name, output bit found);
    found = 1;
    case (name)
      "rx_token_in_packet": test_rx_token_in_packet();
      "rx_token_discard": test_rx_token_discard();
      "rx_token_open": test_rx_token_open();
      "rx_eop_token": test_rx_eop_token();
      "rx_link_fall": test_rx_link_fall();
      default: found = 0;
    endcase
  endtask

// Transaction-level model of the forwarding: routing functions, output sets and dependency masks

// One routing function as firmware loads it into a bank
class gd_route_fn;
  int unsigned num_dst;
  int unsigned num_groups;
  bit          uc_valid    [];
  int unsigned uc_port     [];
  int unsigned group_size  [];
  int unsigned group_port  [][4];
  pmask_t      mc_mask     [];
  int unsigned sl2vl       [NUM_PORTS][NUM_SLS];

  // Random deterministic function over num_dst destinations. Port 0 maps every
  // SL to VL 0 in even functions, so its other output channels get empty masks.
  function void generate_random(int unsigned num_dst_i, int unsigned num_groups_i,
                                int unsigned active_vls, int unsigned index, pmask_t avoid = '0);
    int unsigned perm[NUM_PORTS];
    int unsigned usable[$];
    num_dst = num_dst_i;
    num_groups = num_groups_i;
    uc_valid = new[num_dst];
    uc_port = new[num_dst];
    group_size = new[num_dst];
    group_port = new[num_dst];
    mc_mask = new[num_groups];
    for (int p = 0; p < NUM_PORTS; p++) perm[p] = p;
    perm.shuffle();
    for (int p = 0; p < NUM_PORTS; p++) if (!avoid[perm[p]]) usable.push_back(perm[p]);
    for (int d = 0; d < num_dst; d++) begin
      uc_valid[d] = 1'b1;
      uc_port[d] = usable[(d + d / NUM_PORTS) % usable.size()];
      group_size[d] = 0;
    end
    for (int g = 0; g < num_groups; g++) begin
      mc_mask[g] = pmask_t'($urandom) & ~avoid;
      if (mc_mask[g] == '0) mc_mask[g][usable[g%usable.size()]] = 1'b1;
    end
    for (int o = 0; o < NUM_PORTS; o++)
      for (int s = 0; s < NUM_SLS; s++)
        sl2vl[o][s] = (o == 0 && index % 2 == 0) ? 0 : $urandom_range(active_vls - 1, 0);
  endfunction

  // Adaptive group of a destination, one to four ports. Unused slots repeat the last member. A
  // destination given no group has the primary port alone.
  function void set_group(int unsigned d, int unsigned ports[$]);
    group_size[d] = ports.size();
    for (int g = 0; g < 4; g++) group_port[d][g] = ports[(g < ports.size()) ? g : ports.size() - 1];
  endfunction

  function int unsigned group_member(int unsigned d, int unsigned g);
    return (group_size[d] == 0) ? uc_port[d] : group_port[d][g];
  endfunction

  // Real outputs of a group. A slot may name a port past NUM_PORTS, which is never taken while a
  // real one is there.
  function pmask_t group_mask(int unsigned d);
    pmask_t m;
    int unsigned slots;
    m = '0;
    slots = (group_size[d] == 0) ? 1 : group_size[d];
    for (int g = 0; g < slots; g++)
      if (group_member(d, g) < NUM_PORTS) m[group_member(d, g)] = 1'b1;
    return m;
  endfunction

  // Register image of a unicast entry. PORT and GROUP0 to GROUP3 are 4-bit fields whatever the
  // build, so a port past NUM_PORTS is written as it is.
  function logic [31:0] uc_image(int unsigned d);
    logic [31:0] w;
    w = '0;
    if (d >= num_dst) return w;
    w[0] = uc_valid[d];
    w[7:4] = 4'(uc_port[d]);
    w[9:8] = (group_size[d] == 0) ? 2'd0 : 2'(group_size[d] - 1);
    for (int g = 0; g < 4; g++) w[12+4*g+:4] = 4'(group_member(d, g));
    return w;
  endfunction

  // Output set of a data packet arriving on a port; empty means no route. On an adaptive VL a
  // unicast packet takes exactly one port of this set, its group.
  function pmask_t out_set(kind_e kind, int unsigned dst, int unsigned in_port,
                           bit adaptive = 0);
    pmask_t m;
    m = '0;
    if (kind == KIND_UC) begin
      if (dst < num_dst && uc_valid[dst]) begin
        if (adaptive) m = group_mask(dst);
        else if (uc_port[dst] < NUM_PORTS) m[uc_port[dst]] = 1'b1;
      end
    end else if (kind == KIND_MC) begin
      if (dst < num_groups) m = mc_mask[dst];
      m[in_port] = 1'b0;
    end
    return m;
  endfunction
endclass

class gd_model;
  gd_route_fn fns[$];  // indexed by epoch
  int unsigned active_vls;
  int unsigned mtu;
  int unsigned sls_used;
  vmask_t      adaptive_vls;
  pmask_t      faulty;
  int          current_fn;    // function in force, whose packets are old

  function new();
    active_vls = NUM_VLS;
    mtu = MTU_MAX;
    sls_used = NUM_SLS;
    adaptive_vls = '0;
    faulty = '0;
    current_fn = 0;
  endfunction

  // Arrival VL of a packet decides whether its unicast route is adaptive
  function bit adaptive(gd_packet p);
    return p.kind == KIND_UC && int'(p.vl) < NUM_VLS && adaptive_vls[p.vl];
  endfunction

  function pmask_t packet_set(int fn, gd_packet p);
    return fns[fn].out_set(p.kind, p.dst_id, p.port, adaptive(p));
  endfunction

  // Cause under which the switch must drop a data packet at arrival, or -1 when it is forwarded.
  // dead holds the outputs whose link is down, starved those that never get credit while
  // HOQ_LIMIT is set. A mix of causes that the rules leave open gives CAUSE_UNKNOWN.
  localparam int CAUSE_UNKNOWN = -2;

  function int drop_cause(gd_packet p, pmask_t dead, pmask_t starved);
    pmask_t m;
    pmask_t live;
    if (!p.is_data()) return -1;
    if (p.length < MIN_PKT_BYTES || p.length > mtu + MIN_PKT_BYTES) return CAUSE_MTU;
    m = packet_set(p.fn, p);
    if (m == '0) return CAUSE_NO_ROUTE;
    live = m;
    if (p.fn == current_fn) live &= ~faulty;
    if (live == '0 && (m & dead) == '0) return CAUSE_FAULTY;
    live &= ~dead;
    if ((m & ~dead) == '0) return (p.fn == current_fn && (m & faulty) != '0) ? CAUSE_UNKNOWN : CAUSE_DEAD_OUT;
    if (live == '0) return CAUSE_UNKNOWN;
    if ((live & ~starved) == '0) return (live == m && p.kind == KIND_UC) ? CAUSE_HOQ : CAUSE_UNKNOWN;
    if ((live & starved) != '0) return CAUSE_UNKNOWN;
    return -1;
  endfunction

  // Adaptive choice of the interface specification (Adaptive groups): the slot whose output has
  // the lowest occupancy figure, the lowest slot on a tie. A member in avoid (its link down, or
  // FAULTY for an old packet) is taken only when every member is, so it ranks behind the others
  // whatever its figure. The scoreboard calls it only where every figure is known. That is the
  // quiet switch (no other data packet inside from before the arrival until the packet leaves,
  // group links steady), where an output scores 0 with its link up and 3 with it down, and a
  // directed test that states the figures itself. Everywhere else any member of the group is
  // accepted.
  function int unsigned adaptive_port(int unsigned fn, int unsigned d,
                                      int unsigned figure[NUM_PORTS], pmask_t avoid = '0);
    gd_route_fn f;
    int unsigned best;
    int unsigned slots;
    f = fns[fn];
    slots = (f.group_size[d] == 0) ? 1 : f.group_size[d];
    best = f.group_member(d, 0);
    for (int g = 1; g < slots; g++) begin
      int unsigned m;
      m = f.group_member(d, g);
      if (slot_rank(m, avoid) < slot_rank(best, avoid)) best = m;
      else if (slot_rank(m, avoid) == slot_rank(best, avoid) && m < NUM_PORTS &&
               figure[m] < figure[best])
        best = m;
    end
    return best;
  endfunction

  // A slot past NUM_PORTS comes behind a member in avoid, which comes behind every other member
  function int unsigned slot_rank(int unsigned m, pmask_t avoid);
    if (m >= NUM_PORTS) return 2;
    return avoid[m] ? 1 : 0;
  endfunction

  // VL a NIC puts an SL on
  function int unsigned nic_vl(int unsigned sl);
    return sl % active_vls;
  endfunction

  function int unsigned out_vl(int unsigned fn, int unsigned out_port, int unsigned sl);
    return fns[fn].sl2vl[out_port][sl];
  endfunction

  // Dependency mask of every output channel under function fn: the input
  // channels from which some destination and SL the traffic uses reaches it
  function void dep_masks(int unsigned fn, output chmask_t masks[NUM_CH]);
    gd_route_fn f;
    f = fns[fn];
    foreach (masks[c]) masks[c] = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < sls_used; s++) begin
        int unsigned vin;
        vin = nic_vl(s);
        for (int d = 0; d < f.num_dst; d++) begin
          pmask_t m;
          m = f.out_set(KIND_UC, d, p, vin < NUM_VLS && adaptive_vls[vin]);
          for (int o = 0; o < NUM_PORTS; o++)
            if (m[o]) masks[o*NUM_VLS+f.sl2vl[o][s]][p*NUM_VLS+vin] = 1'b1;
        end
        for (int g = 0; g < f.num_groups; g++) begin
          pmask_t m;
          m = f.out_set(KIND_MC, g, p);
          for (int o = 0; o < NUM_PORTS; o++)
            if (m[o]) masks[o*NUM_VLS+f.sl2vl[o][s]][p*NUM_VLS+vin] = 1'b1;
        end
      end
    end
  endfunction
endclass

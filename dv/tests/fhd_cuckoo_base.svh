// Cuckoo test base

typedef struct {
  acl_rule rule;
  acl_mask mask;
  int      row0;
  int      row1;
} placed_rule;

class fhd_cuckoo_base extends fhd_directed_base;
  int outstanding = 4;
  int next_id;

  function new(string name);
    super.new(name);
  endfunction

  // Compare every field of the family
  static function acl_mask full_mask(bit v6);
    acl_mask m = '{default: 0};
    m.vrf   = '1;
    m.src   = v6 ? '1 : {96'h0, 32'hffff_ffff};
    m.dst   = v6 ? '1 : {96'h0, 32'hffff_ffff};
    m.proto = '1;
    m.sport = '1;
    m.dport = '1;
    m.dscp  = '1;
    return m;
  endfunction

  // Build hash inputs and bucket rows
  static function fhd_h3_ref::vector_t rule_input(acl_rule r, acl_mask m);
    return fhd_h3_ref::acl_masked(
        fhd_h3_ref::acl_key(
            r.vrf, r.src, r.dst, r.proto, r.sport, r.dport, r.dscp
        ),
        fhd_h3_ref::acl_key(
            m.vrf, m.src, m.dst, m.proto, m.sport, m.dport, m.dscp
        ),
        r.v6
    );
  endfunction

  static function int rule_row(acl_rule r, acl_mask m, int way);
    return fhd_h3_ref::acl_row(rule_input(r, m), way);
  endfunction

  static function acl_rule rule_from(acl_rule base, fhd_h3_ref::vector_t input_bits);
    acl_rule r = base;
    r.vrf   = input_bits[311:302];
    r.src   = input_bits[301:174];
    r.dst   = input_bits[173:46];
    r.proto = input_bits[45:38];
    r.sport = input_bits[37:22];
    r.dport = input_bits[21:6];
    r.dscp  = input_bits[5:0];
    return r;
  endfunction

  static function placed_rule place(acl_rule r, acl_mask m);
    placed_rule p;
    p.rule = r;
    p.mask = m;
    p.row0 = rule_row(r, m, 0);
    p.row1 = rule_row(r, m, 1);
    return p;
  endfunction

  // Map a hash to an ACL or host row
  static function int row_of(bit host, bit [15:0] h);
    bit [18:0] product = 19'(h) * 19'd5;
    return host ? int'(product[18:5]) : int'(product[18:10]);
  endfunction

  static function int input_row(bit host, int way, fhd_h3_ref::vector_t input_bits);
    return row_of(host, fhd_h3_ref::hash((host ? 2 : 0) + way, input_bits));
  endfunction

  // Steer one way onto a chosen row, keeping the other way's hash
  static function fhd_h3_ref::vector_q_t steer(bit host, int keep_way, fhd_h3_ref::vector_t base,
                                               fhd_h3_ref::vector_t free, int target, int avoid,
                                               int count);
    int first = (host ? 2 : 0) + keep_way;
    int other = (host ? 2 : 0) + 1 - keep_way;
    fhd_h3_ref::vector_q_t kernel = fhd_h3_ref::null_space(first, first, free);
    fhd_h3_ref::vector_q_t found;
    fhd_h3_ref::vector_t walk = base;
    bit [15:0] parts[$];
    bit [15:0] h = fhd_h3_ref::hash(other, base);
    int limit = (kernel.size() >= 22) ? (1 << 22) : (1 << kernel.size());
    foreach (kernel[i]) parts.push_back(fhd_h3_ref::hash(other, kernel[i]));

    // Walk the kernel in Gray-code order
    for (int n = 1; n < limit && found.size() < count; n++) begin
      int b = 0;
      while (!n[b]) b++;
      walk ^= kernel[b];
      h ^= parts[b];
      if (target >= 0 && row_of(host, h) != target) continue;
      if (target < 0 && row_of(host, h) == avoid) continue;
      found.push_back(walk);
    end
    return found;
  endfunction

  // Find row pairs {a, d} x {b, c}
  function fhd_h3_ref::vector_q_t closed_bases(bit host, fhd_h3_ref::vector_t base,
                                               fhd_h3_ref::vector_t free);
    fhd_h3_ref::vector_q_t bases;
    fhd_h3_ref::vector_q_t step_ac;
    fhd_h3_ref::vector_q_t step_db;
    fhd_h3_ref::vector_q_t step_dc;
    int a = input_row(host, 0, base);
    int b = input_row(host, 1, base);
    step_ac = steer(host, 0, base, free, -1, b, 1);
    step_db = steer(host, 1, base, free, -1, a, 1);
    if (step_ac.size() == 0 || step_db.size() == 0) return bases;
    step_dc = steer(host, 0, step_db[0], free, input_row(host, 1, step_ac[0]), -1, 1);
    if (step_dc.size() == 0) return bases;
    bases = '{base, step_ac[0], step_db[0], step_dc[0]};
    return bases;
  endfunction

  // Limit commands in flight
  task throttle(int limit = -1);
    int most = (limit >= 0) ? limit : outstanding;
    while (env.scoreboard.commands.size() - env.scoreboard.completed >= most) env.cycles(1);
  endtask

  // Find the newest completion with a tag
  function bit [63:0] completion_of(bit [7:0] tag, bit [7:0] opcode);
    for (int i = completions.size() - 1; i >= 0; i--)
    if (completions[i][15:8] == tag && completions[i][7:0] == opcode) return completions[i];
    return '0;
  endfunction

  // Draw a random rule
  function acl_rule random_rule(int tuple, bit v6);
    acl_rule r = make_rule(tuple, v6, -1, -1, next_id, $urandom_range(15));
    if (!v6) begin
      r.src[127:32] = '0;
      r.dst[127:32] = '0;
    end
    next_id++;
    return r;
  endfunction

  task read_register(bit [11:0] addr, output int value);
    bit [31:0] data;
    env.axil_read(addr, data);
    value = int'(data);
  endtask

  // Look up a rule's key
  task probe_rule(acl_rule r);
    probe(rule_key(r));
  endtask
endclass

// Key generator with hot rules and host routes
class fhd_cuckoo_key_gen extends fhd_key_gen;
  acl_rule hot[$];
  host_entry hot_hosts[$];
  int hot_weight = 70;
  longint hot_draws;

  function new(fhd_model model, int seed);
    super.new(model, seed);
    route_weight = 0;
    host_weight  = 0;
    rule_weight  = 80;
  endfunction

  virtual function key_item next();
    if (hot_hosts.size() > 0 && random.range(99) < hot_weight / 2) begin
      hot_draws++;
      draws++;
      return host_key(hot_hosts[random.range(hot_hosts.size()-1)]);
    end
    if (hot.size() > 0 && random.range(99) < hot_weight) begin
      hot_draws++;
      draws++;
      return rule_key(hot[random.range(hot.size()-1)]);
    end
    return super.next();
  endfunction
endclass

// H3 hash reference

class fhd_h3_ref;
  typedef bit [311:0] vector_t;
  typedef vector_t vector_q_t[$];

  localparam int MatrixCount = 4;
  localparam int InputBits = 312;
  localparam bit [63:0] Seed = 64'h9E37_79B9_7F4A_7C15;

  static bit [15:0] matrix[MatrixCount][InputBits];
  static bit built;

  // Generate the four matrices
  static function void build();
    bit [63:0] state;
    if (built) return;
    for (int m = 0; m < MatrixCount; m++) begin
      state = Seed + 64'(m);
      for (int i = 0; i < InputBits; i++) begin
        state ^= state << 13;
        state ^= state >> 7;
        state ^= state << 17;
        matrix[m][i] = state[63:48];
      end
    end
    built = 1;
  endfunction

  static function bit [15:0] hash(int m, vector_t data);
    bit [15:0] h = '0;
    build();
    for (int i = 0; i < InputBits; i++) if (data[i]) h ^= matrix[m][i];
    return h;
  endfunction

  // Pack ACL and host inputs
  static function vector_t acl_key(bit [9:0] vrf, bit [127:0] src, bit [127:0] dst, bit [7:0] proto,
                                   bit [15:0] sport, bit [15:0] dport, bit [5:0] dscp);
    return {vrf, src, dst, proto, sport, dport, dscp};
  endfunction

  static function vector_t host_key(bit [9:0] vrf, bit [127:0] addr);
    return vector_t'({vrf, addr});
  endfunction

  // IPv4 keys and masks keep only the low 32 address bits
  static function vector_t acl_masked(vector_t key, vector_t mask, bit v6);
    vector_t keep = '1;
    if (!v6) begin
      keep[301:206] = '0;
      keep[173:78]  = '0;
    end
    return key & mask & keep;
  endfunction

  // Row indices
  static function int acl_row(vector_t masked, int way);
    bit [18:0] product = 19'(hash(way, masked)) * 19'd5;
    return int'(product[18:10]);
  endfunction

  static function int host_row(bit [9:0] vrf, bit [127:0] addr, int way);
    bit [18:0] product = 19'(hash(2 + way, host_key(vrf, addr))) * 19'd5;
    return int'(product[18:5]);
  endfunction

  // Kernel of two matrices over the free input bits
  static function vector_q_t null_space(int first, int second, vector_t free);
    bit [31:0] pivot_vec[32];
    vector_t pivot_combo[32];
    bit [31:0] has_pivot = '0;
    vector_q_t kernel;
    build();
    for (int i = 0; i < InputBits; i++) begin
      bit [31:0] column;
      vector_t combo;
      if (!free[i]) continue;
      column = {matrix[first][i], matrix[second][i]};
      combo = '0;
      combo[i] = 1'b1;
      for (int p = 31; p >= 0; p--) begin
        if (column[p] && has_pivot[p]) begin
          column ^= pivot_vec[p];
          combo ^= pivot_combo[p];
        end
      end
      if (column == '0) begin
        kernel.push_back(combo);
      end else begin
        for (int p = 31; p >= 0; p--) begin
          if (column[p]) begin
            pivot_vec[p]   = column;
            pivot_combo[p] = combo;
            has_pivot[p]   = 1'b1;
            break;
          end
        end
      end
    end
    return kernel;
  endfunction

  // Return up to count distinct inputs that hash like base in both matrices
  static function vector_q_t collide(int first, int second, vector_t base, vector_t free,
                                     int count);
    vector_q_t kernel = null_space(first, second, free);
    vector_q_t result;
    for (int n = 0; n < count; n++) begin
      vector_t input_bits = base;
      if (kernel.size() < 31 && n >= (1 << kernel.size())) break;
      for (int b = 0; b < kernel.size() && b < 31; b++) if (n[b]) input_bits ^= kernel[b];
      result.push_back(input_bits);
    end
    return result;
  endfunction

  static function vector_q_t acl_collide(vector_t masked, vector_t free, int count);
    return collide(0, 1, masked, free, count);
  endfunction

  // Host addresses of one VRF that share both rows
  static function vector_q_t host_collide(bit [9:0] vrf, bit [127:0] addr, int count);
    vector_t free = '0;
    free[127:0] = '1;
    return collide(2, 3, host_key(vrf, addr), free, count);
  endfunction
endclass

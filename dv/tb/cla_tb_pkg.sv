// Testbench classes: rules, descriptors, the text reader and the reference model.
// Word layouts are coded here from the interface specification, not taken from
// the RTL packages, so that a layout fault in either one shows up as a failure.
package cla_tb_pkg;
  import cla_match_pkg::*;
  import cla_layout_pkg::*;

  typedef bit [511:0] big_t;
  typedef bit [127:0] field_t;
  typedef bit [1023:0] desc_bits_t;
  typedef bit [191:0] result_bits_t;

  localparam int HDR_BITS = 512;
  localparam int TUSER_BITS = 51;
  localparam int NUM_PROFILE_REGS = 8;
  // Table depths of the specification. The layout build shrinks them with
  // the same defines as the RTL package.
`ifdef CLA_NODES_PER_TREE
  localparam int NODE_COUNT = `CLA_NODES_PER_TREE;
`else
  localparam int NODE_COUNT = 4096;
`endif
`ifdef CLA_LEAVES_PER_TREE
  localparam int LEAF_COUNT = `CLA_LEAVES_PER_TREE;
`else
  localparam int LEAF_COUNT = 8192;
`endif
`ifdef CLA_RULE_SLOTS
  localparam int SLOT_COUNT = `CLA_RULE_SLOTS;
`else
  localparam int SLOT_COUNT = 49152;
`endif
`ifdef CLA_ACTIONS
  localparam int ACTION_COUNT = `CLA_ACTIONS;
`else
  localparam int ACTION_COUNT = 8192;
`endif
  localparam int COUNTER_COUNT = ACTION_COUNT;

  // Opcodes, table codes and status codes
  localparam int OPC_NOP = 'h00;
  localparam int OPC_NODE_WR = 'h01;
  localparam int OPC_LEAF_WR = 'h02;
  localparam int OPC_RULE_WR = 'h03;
  localparam int OPC_ROOT_WR = 'h04;
  localparam int OPC_OVF_WR = 'h05;
  localparam int OPC_ACT_WR = 'h06;
  localparam int OPC_COMMIT = 'h07;
  localparam int OPC_CTR_RD = 'h08;
  localparam int OPC_TBL_RD = 'h09;

  localparam int STS_OK = 'h00;
  localparam int STS_OPCODE = 'h01;
  localparam int STS_RANGE = 'h02;
  localparam int STS_LIVE_GEN = 'h03;
  localparam int STS_NOT_BUILT = 'h04;

  localparam int CHILD_E = 0;
  localparam int CHILD_I = 1;
  localparam int CHILD_L = 2;
  localparam int CHILD_X = 3;

  // Error log codes
  localparam int LOGC_DESC_OPCODE = 'h01;
  localparam int LOGC_DESC_RANGE = 'h02;
  localparam int LOGC_DESC_LIVE_GEN = 'h03;
  localparam int LOGC_FETCH_AXI = 'h06;
  localparam int LOGC_CPL_AXI = 'h07;
  localparam int LOGC_RDBK_AXI = 'h08;
  localparam int LOGC_LOOKUP_ECC = 'h10;
  localparam int LOGC_LOOKUP_BAD = 'h11;
  localparam int LOGC_ACTION_ECC = 'h12;
  localparam int LOGC_LOOKUP_CORR = 'h13;
  localparam int LOGC_COUNTER_ECC = 'h14;
  localparam int LOGC_READ_ECC = 'h20;
  localparam int LOGC_READ_CORR = 'h21;
  localparam int LOGC_SCRUB_CORR = 'h30;
  localparam int LOGC_SCRUB_ECC = 'h31;

  // Table codes
  localparam int TBL_NODE = 0;
  localparam int TBL_BASE = 1;
  localparam int TBL_LEAF = 2;
  localparam int TBL_ROOT = 3;
  localparam int TBL_SLOT = 4;
  localparam int TBL_VIS = 5;
  localparam int TBL_ACTION = 6;
  localparam int TBL_OVF = 7;
  localparam int TBL_COUNTER = 8;

  // CSR offsets
  localparam bit [11:0] CSR_ID = 12'h000;
  localparam bit [11:0] CSR_BUILD0 = 12'h004;
  localparam bit [11:0] CSR_BUILD1 = 12'h008;
  localparam bit [11:0] CSR_BUILD2 = 12'h00C;
  localparam bit [11:0] CSR_CTRL = 12'h010;
  localparam bit [11:0] CSR_STATUS = 12'h014;
  localparam bit [11:0] CSR_INT_STATUS = 12'h018;
  localparam bit [11:0] CSR_INT_ENABLE = 12'h01C;
  localparam bit [11:0] CSR_CMD_BASE_LO = 12'h020;
  localparam bit [11:0] CSR_CMD_BASE_HI = 12'h024;
  localparam bit [11:0] CSR_CMD_SIZE = 12'h028;
  localparam bit [11:0] CSR_CMD_PROD = 12'h02C;
  localparam bit [11:0] CSR_CMD_CONS = 12'h030;
  localparam bit [11:0] CSR_CPL_BASE_LO = 12'h034;
  localparam bit [11:0] CSR_CPL_BASE_HI = 12'h038;
  localparam bit [11:0] CSR_CPL_SIZE = 12'h03C;
  localparam bit [11:0] CSR_CPL_PROD = 12'h040;
  localparam bit [11:0] CSR_CPL_CONS = 12'h044;
  localparam bit [11:0] CSR_UPD_SHARE = 12'h048;
  localparam bit [11:0] CSR_DEFAULT_ACTION = 12'h04C;
  localparam bit [11:0] CSR_FAIL_ACTION_LO = 12'h050;
  localparam bit [11:0] CSR_FAIL_ACTION_HI = 12'h054;
  localparam bit [11:0] CSR_FAIL_COUNTER = 12'h058;
  localparam bit [11:0] CSR_ECC_INJECT = 12'h05C;
  localparam bit [11:0] CSR_GEN = 12'h060;
  localparam bit [11:0] CSR_LIVE0 = 12'h064;
  localparam bit [11:0] CSR_LIVE1 = 12'h068;
  localparam bit [11:0] CSR_ERR_LOG_STATUS = 12'h06C;
  localparam bit [11:0] CSR_ERR_LOG_LO = 12'h070;
  localparam bit [11:0] CSR_ERR_LOG_HI = 12'h074;
  localparam bit [11:0] CSR_ECC_CORR_CNT = 12'h078;
  localparam bit [11:0] CSR_ECC_UNCORR_CNT = 12'h07C;
  localparam bit [11:0] CSR_LOOKUP_CNT_LO = 12'h080;
  localparam bit [11:0] CSR_LOOKUP_CNT_HI = 12'h084;
  localparam bit [11:0] CSR_HIT_CNT_LO = 12'h088;
  localparam bit [11:0] CSR_HIT_CNT_HI = 12'h08C;
  localparam bit [11:0] CSR_MISS_CNT_LO = 12'h090;
  localparam bit [11:0] CSR_MISS_CNT_HI = 12'h094;
  localparam bit [11:0] CSR_SAVED_CPL0 = 12'h0A0;
  localparam bit [11:0] CSR_SCRUB_CTRL = 12'h0B0;
  localparam bit [11:0] CSR_SCRUB_PASS = 12'h0B4;
  localparam bit [11:0] CSR_SCRUB_POS = 12'h0B8;
  localparam bit [11:0] CSR_ECC_CORR_T = 12'h100;
  localparam bit [11:0] CSR_ECC_UNCORR_T = 12'h104;
  localparam bit [11:0] CSR_PROFILE = 12'h400;

  localparam bit [31:0] BLOCK_ID = 32'h434C_4131;

  // ---------------------------------------------------------------------------
  // Build sizes, from the specification
  // ---------------------------------------------------------------------------
  // Build parameters that the text reader and the model need, set by the top
  class tb_build;
    static int num_trees = 4;
    static int ovf_entries = 256;
  endclass

  function automatic int spec_latency(int node_stages, int bucket_stages);
    return 3 * node_stages + bucket_stages + 20;
  endfunction

  function automatic int spec_fifo_depth(int node_stages, int bucket_stages);
    int depth;
    depth = 1;
    while (depth < spec_latency(node_stages, bucket_stages) + 4) depth = depth * 2;
    return depth;
  endfunction

  function automatic int spec_buckets(int num_trees, int bucket_stages);
    return SLOT_COUNT / (num_trees * bucket_stages);
  endfunction

  function automatic int spec_level_depth(int node_stages, int level);
    if (level >= node_stages) return 0;
    if (level == 0) return 4;
    if (level == 1) return 32;
    if (level == 2) return 128;
    return (NODE_COUNT - 164) / (node_stages - 3);
  endfunction

  // ---------------------------------------------------------------------------
  // Key layout, by name
  // ---------------------------------------------------------------------------
  function automatic string field_name(int field);
    case (LAYOUT_NAME)
      "min": begin
        case (field)
          0: return "DA";
          1: return "DP";
          default: return "";
        endcase
      end
      "ipv6": begin
        case (field)
          0: return "SA";
          1: return "DA";
          2: return "proto";
          3: return "SP";
          4: return "DP";
          default: return "";
        endcase
      end
      default: begin
        case (field)
          0: return "SA";
          1: return "DA";
          2: return "proto";
          3: return "SP";
          4: return "DP";
          5: return "flags";
          default: return "";
        endcase
      end
    endcase
  endfunction

  // Field id of a name in this layout, -1 if the layout has no such field,
  // -2 if no layout has it
  function automatic int field_by_name(string name);
    for (int f = 0; f < NUM_FIELDS; f++) if (field_name(f) == name) return f;
    if (name == "SA" || name == "DA" || name == "proto" || name == "SP" || name == "DP" ||
        name == "flags")
      return -1;
    return -2;
  endfunction

  function automatic int field_width(int field);
    return int'(FIELD_W[field]);
  endfunction

  function automatic field_t width_mask(int width);
    field_t mask;
    mask = '0;
    for (int b = 0; b < width && b < 128; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  function automatic int key_offset(int field);
    int offset;
    offset = 0;
    for (int f = 0; f < field; f++) offset += field_width(f);
    return offset;
  endfunction

  function automatic int prefix_bits(int width);
    int bits;
    bits = 0;
    while ((1 << bits) < width + 1) bits++;
    return bits;
  endfunction

  // Slot operand B width: prefix length, range high or mask
  function automatic int slot_b_bits(int field);
    if (FIELD_MATCH[field] == MATCH_PREFIX) return prefix_bits(field_width(field));
    return field_width(field);
  endfunction

  function automatic int slot_field_offset(int field);
    int offset;
    offset = 0;
    for (int f = 0; f < field; f++) offset += field_width(f) + slot_b_bits(f);
    return offset;
  endfunction

  function automatic int slot_prio_offset();
    return slot_field_offset(NUM_FIELDS);
  endfunction

  // Slot layout table of the specification, to catch a layout package that
  // disagrees with it
  function automatic int spec_slot_prio_offset();
    case (LAYOUT_NAME)
      "min":   return 70;
      "ipv6":  return 352;
      default: return 172;
    endcase
  endfunction

  function automatic int layout_code();
    case (LAYOUT_NAME)
      "min":   return 0;
      "ipv6":  return 2;
      default: return 1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Numbers
  // ---------------------------------------------------------------------------
  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  // Decimal or 0x-hex, up to 512 bits
  function automatic bit parse_number(string text, output big_t value);
    int digit;
    value = '0;
    if (text.len() == 0) return 1'b0;
    if (text.len() > 2 && text.getc(0) == "0" && (text.getc(1) == "x" || text.getc(1) == "X")) begin
      for (int i = 2; i < text.len(); i++) begin
        if (text.getc(i) == "_") continue;
        digit = hex_digit(text.getc(i));
        if (digit < 0) return 1'b0;
        value = (value << 4) | big_t'(digit);
      end
      return 1'b1;
    end
    for (int i = 0; i < text.len(); i++) begin
      if (text.getc(i) == "_") continue;
      if (text.getc(i) < "0" || text.getc(i) > "9") return 1'b0;
      value = value * 10 + big_t'(text.getc(i) - "0");
    end
    return 1'b1;
  endfunction

  function automatic bit is_dotted(string text);
    int dots;
    dots = 0;
    for (int i = 0; i < text.len(); i++) if (text.getc(i) == ".") dots++;
    return dots == 3;
  endfunction

  function automatic bit parse_dotted(string text, output bit [31:0] value);
    int   part;
    int   start;
    big_t number;
    value = '0;
    part  = 0;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == ".") begin
        if (!parse_number(text.substr(start, i - 1), number) || number > 255 || part > 3)
          return 1'b0;
        value = {value[23:0], number[7:0]};
        part++;
        start = i + 1;
      end
    end
    return part == 4;
  endfunction

  // A field value: number or, in an address field, a dotted IPv4 address. In a
  // 128-bit field a dotted address is the IPv4-mapped address ::ffff:a.b.c.d.
  function automatic bit parse_field_value(string text, int field, output field_t value,
                                           output bit mapped);
    bit [31:0] address;
    big_t number;
    mapped = 1'b0;
    value  = '0;
    if (is_dotted(text)) begin
      if (!parse_dotted(text, address)) return 1'b0;
      value = field_t'(address);
      if (field_width(field) > 32) begin
        value[47:32] = 16'hffff;
        mapped = 1'b1;
      end
      return 1'b1;
    end
    if (!parse_number(text, number)) return 1'b0;
    value = number[127:0];
    return 1'b1;
  endfunction

  function automatic int find_char(string text, byte c);
    for (int i = 0; i < text.len(); i++) if (text.getc(i) == c) return i;
    return -1;
  endfunction

  // Tokens of one line, comment removed
  function automatic void split_line(string line, ref string tokens[$]);
    int start;
    bit in_token;
    tokens.delete();
    in_token = 1'b0;
    start = 0;
    for (int i = 0; i <= line.len(); i++) begin
      byte c;
      c = (i < line.len()) ? line.getc(i) : 8'd32;
      if (c == "#") c = 8'd0;
      if (c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13 || c == 8'd0) begin
        if (in_token) tokens.push_back(line.substr(start, i - 1));
        in_token = 1'b0;
        if (c == 8'd0) break;
      end else if (!in_token) begin
        in_token = 1'b1;
        start = i;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------
  class tb_rule;
    int id;
    int prio;
    field_t op_a[MAX_FIELDS];
    field_t op_b[MAX_FIELDS];
    int act_index;  // -1 until the name is resolved
    string act_name;
    bit valid;

    function new();
      id = 0;
      prio = 0;
      act_index = -1;
      act_name = "";
      valid = 1'b1;
      for (int f = 0; f < MAX_FIELDS; f++) set_wild(f);
    endfunction

    function void set_wild(int field);
      op_a[field] = '0;
      op_b[field] = '0;
      if (field < NUM_FIELDS && FIELD_MATCH[field] == MATCH_RANGE)
        op_b[field] = width_mask(field_width(field));
    endfunction

    function tb_rule copy();
      tb_rule other;
      other = new();
      other.id = id;
      other.prio = prio;
      other.op_a = op_a;
      other.op_b = op_b;
      other.act_index = act_index;
      other.act_name = act_name;
      other.valid = valid;
      return other;
    endfunction

    function bit field_match(int field, field_t key_field);
      int width;
      int length;
      field_t mask;
      width = field_width(field);
      case (FIELD_MATCH[field])
        MATCH_PREFIX: begin
          length = int'(op_b[field][15:0]);
          if (op_b[field] > field_t'(width)) length = width;
          if (length == 0) return 1'b1;
          mask = width_mask(width) & ~width_mask(width - length);
          return (key_field & mask) == (op_a[field] & mask);
        end
        MATCH_RANGE: return op_a[field] <= key_field && key_field <= op_b[field];
        default: return (key_field & op_b[field]) == (op_a[field] & op_b[field]);
      endcase
    endfunction

    function bit covers(field_t key_fields[MAX_FIELDS]);
      if (!valid) return 1'b0;
      for (int f = 0; f < NUM_FIELDS; f++) if (!field_match(f, key_fields[f])) return 1'b0;
      return 1'b1;
    endfunction

    // A random field value inside the rule
    function field_t random_inside(int field);
      int width;
      field_t value;
      field_t mask;
      int length;
      width = field_width(field);
      for (int b = 0; b < 128; b += 32) value[b+:32] = $urandom;
      value &= width_mask(width);
      case (FIELD_MATCH[field])
        MATCH_PREFIX: begin
          length = op_b[field] > field_t'(width) ? width : int'(op_b[field][15:0]);
          mask   = width_mask(width) & ~width_mask(width - length);
          value  = (value & ~mask) | (op_a[field] & mask);
        end
        MATCH_RANGE: begin
          if (op_b[field] >= op_a[field]) begin
            field_t span;
            span = op_b[field] - op_a[field] + 1;
            if (span != 0) value = op_a[field] + (value % span);
          end
        end
        default: value = (value & ~op_b[field]) | (op_a[field] & op_b[field]);
      endcase
      return value;
    endfunction

    // Slot word (data bits) of the specification's slot layout
    function big_t slot_word();
      big_t word;
      int   offset;
      word = '0;
      for (int f = 0; f < NUM_FIELDS; f++) begin
        offset = slot_field_offset(f);
        for (int b = 0; b < field_width(f); b++) word[offset+b] = op_a[f][b];
        for (int b = 0; b < slot_b_bits(f); b++) word[offset+field_width(f)+b] = op_b[f][b];
      end
      offset = slot_prio_offset();
      word[offset+:16] = prio[15:0];
      word[offset+16+:16] = id[15:0];
      word[offset+32+:13] = act_index[12:0];
      word[offset+45] = valid;
      return word;
    endfunction

    function string describe();
      return $sformatf("rule id=%0d prio=%0d act=%0d", id, prio, act_index);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  class tb_desc;
    int opcode;
    int tree;
    bit gen;
    bit write_a;
    bit write_b;
    bit clear;
    int table_code;
    int stage;
    int index;
    bit [63:0] rdbk_addr;
    big_t data_a;
    bit [63:0] data_b;
    bit raw_data;  // data words given literally

    // Node content and bases
    int cuts;
    int field_id[3];
    field_t endpoint[3];
    int child_type[8];
    int node_level;
    int node_index;
    int leaf_base;
    // Leaf
    int bucket;
    int slot_mask;
    // Slot and visibility
    tb_rule rule;
    int vis;
    // Root
    bit root_valid;
    bit root_is_leaf;
    int root_level;
    int root_index;
    // Action
    bit [63:0] act_rec;
    string act_name;

    int expect_status;  // -1: the usual status of the opcode
    string text;

    function new();
      opcode = OPC_NOP;
      tree = 0;
      gen = 1'b0;
      write_a = 1'b0;
      write_b = 1'b0;
      clear = 1'b0;
      table_code = 0;
      stage = 0;
      index = 0;
      rdbk_addr = '0;
      data_a = '0;
      data_b = '0;
      raw_data = 1'b0;
      cuts = 0;
      field_id = '{0, 0, 0};
      endpoint = '{0, 0, 0};
      child_type = '{0, 0, 0, 0, 0, 0, 0, 0};
      node_level = 0;
      node_index = 0;
      leaf_base = 0;
      bucket = 0;
      slot_mask = 0;
      rule = null;
      vis = 0;
      root_valid = 1'b0;
      root_is_leaf = 1'b0;
      root_level = 0;
      root_index = 0;
      act_rec = '0;
      act_name = "";
      expect_status = -1;
      text = "";
    endfunction

    function tb_desc copy();
      tb_desc other;
      other = new();
      other.opcode = opcode;
      other.tree = tree;
      other.gen = gen;
      other.write_a = write_a;
      other.write_b = write_b;
      other.clear = clear;
      other.table_code = table_code;
      other.stage = stage;
      other.index = index;
      other.rdbk_addr = rdbk_addr;
      other.data_a = data_a;
      other.data_b = data_b;
      other.raw_data = raw_data;
      other.cuts = cuts;
      other.field_id = field_id;
      other.endpoint = endpoint;
      other.child_type = child_type;
      other.node_level = node_level;
      other.node_index = node_index;
      other.leaf_base = leaf_base;
      other.bucket = bucket;
      other.slot_mask = slot_mask;
      other.rule = (rule == null) ? null : rule.copy();
      other.vis = vis;
      other.root_valid = root_valid;
      other.root_is_leaf = root_is_leaf;
      other.root_level = root_level;
      other.root_index = root_index;
      other.act_rec = act_rec;
      other.act_name = act_name;
      other.expect_status = expect_status;
      other.text = text;
      return other;
    endfunction

    // Status expected in the completion when the descriptor is valid
    function int usual_status();
      if (expect_status >= 0) return expect_status;
      case (opcode)
        OPC_OVF_WR:
        if (index >= tb_build::ovf_entries || (!write_a && !write_b)) return STS_RANGE;
        OPC_CTR_RD: if (index >= COUNTER_COUNT) return STS_RANGE;
        OPC_TBL_RD: begin
          if (table_code == TBL_OVF && index >= tb_build::ovf_entries) return STS_RANGE;
          if (table_code == TBL_COUNTER && (stage > 1 || index >= COUNTER_COUNT)) return STS_RANGE;
        end
        default: ;
      endcase
      return STS_OK;
    endfunction

    function void build_data();
      if (raw_data) return;
      data_a = '0;
      data_b = '0;
      case (opcode)
        OPC_NODE_WR: begin
          data_a[1:0] = cuts[1:0];
          for (int c = 0; c < 3; c++) data_a[2+3*c+:3] = field_id[c][2:0];
          for (int n = 0; n < 8; n++) data_a[11+2*n+:2] = child_type[n][1:0];
          for (int c = 0; c < 3; c++)
          for (int b = 0; b < FIELD_MAX_W; b++) data_a[27+c*FIELD_MAX_W+b] = endpoint[c][b];
          data_b[4:0]   = node_level[4:0];
          data_b[16:5]  = node_index[11:0];
          data_b[29:17] = leaf_base[12:0];
        end
        OPC_LEAF_WR: begin
          data_a[15:0]  = bucket[15:0];
          data_a[31:16] = slot_mask[15:0];
        end
        OPC_RULE_WR, OPC_OVF_WR: begin
          if (rule != null) data_a = rule.slot_word();
          data_b[15:0] = vis[15:0];
        end
        OPC_ROOT_WR: begin
          data_b[12:0] = root_index[12:0];
          data_b[17:13] = root_level[4:0];
          data_b[18] = root_is_leaf;
          data_b[19] = root_valid;
        end
        OPC_ACT_WR: data_a[63:0] = act_rec;
        default: ;
      endcase
    endfunction

    function desc_bits_t pack();
      desc_bits_t bits;
      build_data();
      bits = '0;
      bits[7:0] = opcode[7:0];
      bits[10:8] = tree[2:0];
      bits[11] = gen;
      bits[12] = write_a;
      bits[13] = write_b;
      bits[14] = clear;
      bits[19:16] = table_code[3:0];
      bits[24:20] = stage[4:0];
      bits[47:32] = index[15:0];
      bits[127:64] = rdbk_addr;
      bits[639:128] = data_a;
      bits[703:640] = data_b;
      return bits;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Text reader for descriptor, rule and key files
  // ---------------------------------------------------------------------------
  typedef struct {
    big_t hdr;
    bit [50:0] tuser;
    int expect_rule;  // rule id, -1 miss, -2 not given
    int gap;  // idle cycles the parser leaves before offering the key
  } key_item_t;

  class tb_text;
    static int act_by_name[string];
    static bit [63:0] rec_by_name[string];
    static int errors;
    static string last_error;

    static function void clear_names();
      act_by_name.delete();
      rec_by_name.delete();
    endfunction

    static function void fail(string where, string what);
      errors++;
      last_error = {where, ": ", what};
      $display("ERROR reader %s: %s", where, what);
    endfunction

    // Split name=value tokens after the keyword
    static function bit pairs(string tokens[$], string where, ref string names[$],
                              ref string values[$]);
      int eq;
      names.delete();
      values.delete();
      for (int i = 1; i < tokens.size(); i++) begin
        eq = find_char(tokens[i], "=");
        if (eq <= 0) begin
          fail(where, {"token without '=': ", tokens[i]});
          return 1'b0;
        end
        names.push_back(tokens[i].substr(0, eq - 1));
        values.push_back(tokens[i].substr(eq + 1, tokens[i].len() - 1));
      end
      return 1'b1;
    endfunction

    static function bit number_of(string text, string where, output int value);
      big_t number;
      value = 0;
      if (!parse_number(text, number)) begin
        fail(where, {"bad number ", text});
        return 1'b0;
      end
      value = int'(number[31:0]);
      return 1'b1;
    endfunction

    // One rule field operand pair from its text form
    static function bit rule_field(tb_rule rule, int field, string text, string where);
      int slash;
      int dash;
      field_t value;
      field_t second;
      bit mapped;
      bit mapped2;
      big_t number;
      int width;
      width = field_width(field);
      if (text == "*") begin
        rule.set_wild(field);
        return 1'b1;
      end
      case (FIELD_MATCH[field])
        MATCH_PREFIX: begin
          slash = find_char(text, "/");
          if (slash < 0) begin
            if (!parse_field_value(text, field, value, mapped)) begin
              fail(where, {"bad prefix ", text});
              return 1'b0;
            end
            rule.op_a[field] = value & width_mask(width);
            rule.op_b[field] = field_t'(width);
            return 1'b1;
          end
          if (!parse_field_value(
                  text.substr(0, slash - 1), field, value, mapped
              ) || !parse_number(
                  text.substr(slash + 1, text.len() - 1), number
              )) begin
            fail(where, {"bad prefix ", text});
            return 1'b0;
          end
          rule.op_a[field] = value & width_mask(width);
          rule.op_b[field] = (mapped && number != 0) ? field_t'(number + 96) : number[127:0];
        end
        MATCH_RANGE: begin
          dash = find_char(text, "-");
          if (dash < 0) begin
            if (!parse_field_value(text, field, value, mapped)) begin
              fail(where, {"bad range ", text});
              return 1'b0;
            end
            rule.op_a[field] = value;
            rule.op_b[field] = value;
            return 1'b1;
          end
          if (!parse_field_value(
                  text.substr(0, dash - 1), field, value, mapped
              ) || !parse_field_value(
                  text.substr(dash + 1, text.len() - 1), field, second, mapped2
              )) begin
            fail(where, {"bad range ", text});
            return 1'b0;
          end
          rule.op_a[field] = value;
          rule.op_b[field] = second;
        end
        default: begin
          slash = find_char(text, "/");
          if (slash < 0) begin
            if (!parse_field_value(text, field, value, mapped)) begin
              fail(where, {"bad value ", text});
              return 1'b0;
            end
            rule.op_a[field] = value;
            rule.op_b[field] = width_mask(width);
            return 1'b1;
          end
          if (!parse_field_value(
                  text.substr(0, slash - 1), field, value, mapped
              ) || !parse_field_value(
                  text.substr(slash + 1, text.len() - 1), field, second, mapped2
              )) begin
            fail(where, {"bad value/mask ", text});
            return 1'b0;
          end
          rule.op_a[field] = value;
          rule.op_b[field] = second;
        end
      endcase
      return 1'b1;
    endfunction

    // Action given by name or number; -1 stays unresolved until a later
    // ACT_WR names it
    static function int action_of(string text, string where, output string name);
      big_t number;
      name = "";
      if (parse_number(text, number)) return int'(number[12:0]);
      name = text;
      if (act_by_name.exists(text)) return act_by_name[text];
      return -1;
    endfunction

    // Fields of a rule from name=value pairs; other names are left for the caller
    static function bit rule_pairs(tb_rule rule, string names[$], string values[$], string where,
                                   ref bit content);
      int field;
      content = 1'b0;
      for (int i = 0; i < names.size(); i++) begin
        field = field_by_name(names[i]);
        if (field >= 0) begin
          content = 1'b1;
          if (!rule_field(rule, field, values[i], where)) return 1'b0;
        end else if (field == -1) begin
          content = 1'b1;  // a field of another layout, dropped
        end else if (names[i] == "id") begin
          content = 1'b1;
          if (!number_of(values[i], where, rule.id)) return 1'b0;
        end else if (names[i] == "prio") begin
          content = 1'b1;
          if (!number_of(values[i], where, rule.prio)) return 1'b0;
        end else if (names[i] == "act") begin
          content = 1'b1;
          rule.act_index = action_of(values[i], where, rule.act_name);
        end
      end
      return 1'b1;
    endfunction

    // RULE and ACTION lines of a rule file
    static function bit read_rules(string path, ref tb_rule rules[$]);
      int fd;
      string line;
      string tokens[$];
      string names[$];
      string values[$];
      string where;
      int number;
      bit content;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail(path, "cannot open");
        return 1'b0;
      end
      number = 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        number++;
        where = $sformatf("%s:%0d", path, number);
        split_line(line, tokens);
        if (tokens.size() == 0) continue;
        if (!pairs(tokens, where, names, values)) begin
          $fclose(fd);
          return 1'b0;
        end
        if (tokens[0] == "ACTION") begin
          string name;
          big_t  rec;
          name = "";
          rec  = '0;
          for (int i = 0; i < names.size(); i++) begin
            if (names[i] == "name") name = values[i];
            else if (names[i] == "rec") void'(parse_number(values[i], rec));
          end
          rec_by_name[name] = rec[63:0];
        end else if (tokens[0] == "RULE") begin
          tb_rule rule;
          rule = new();
          if (!rule_pairs(rule, names, values, where, content)) begin
            $fclose(fd);
            return 1'b0;
          end
          rules.push_back(rule);
        end else begin
          fail(where, {"unknown line ", tokens[0]});
          $fclose(fd);
          return 1'b0;
        end
      end
      $fclose(fd);
      return 1'b1;
    endfunction

    // Place field values at the profile's offsets, so that the profile rebuilds them
    static function big_t place_fields(field_t values[MAX_FIELDS], int offsets[MAX_FIELDS],
                                       int widths[MAX_FIELDS]);
      big_t hdr;
      hdr = '0;
      for (int f = 0; f < NUM_FIELDS; f++)
      for (int b = 0; b < widths[f] && b < field_width(f); b++)
      if (offsets[f] + b < HDR_BITS) hdr[offsets[f]+b] = values[f][b];
      return hdr;
    endfunction

    // KEY lines; profile offsets are those the caller programs
    static function bit read_keys(string path, int prof_offset[NUM_PROFILE_REGS][MAX_FIELDS],
                                  int prof_width[NUM_PROFILE_REGS][MAX_FIELDS],
                                  ref key_item_t keys[$]);
      int fd;
      string line;
      string tokens[$];
      string names[$];
      string values[$];
      string where;
      int number;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail(path, "cannot open");
        return 1'b0;
      end
      number = 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        key_item_t item;
        field_t fields[MAX_FIELDS];
        int profile;
        bit mapped;
        int field;
        number++;
        where = $sformatf("%s:%0d", path, number);
        split_line(line, tokens);
        if (tokens.size() == 0) continue;
        if (tokens[0] != "KEY" || !pairs(tokens, where, names, values)) begin
          fail(where, "expected a KEY line");
          $fclose(fd);
          return 1'b0;
        end
        for (int f = 0; f < MAX_FIELDS; f++) fields[f] = '0;
        profile = 0;
        item.expect_rule = -2;
        item.gap = 0;
        for (int i = 0; i < names.size(); i++) begin
          field = field_by_name(names[i]);
          if (field >= 0) begin
            if (!parse_field_value(values[i], field, fields[field], mapped)) begin
              fail(where, {"bad field value ", values[i]});
              $fclose(fd);
              return 1'b0;
            end
          end else if (names[i] == "profile") begin
            void'(number_of(values[i], where, profile));
          end else if (names[i] == "expect") begin
            if (values[i] == "miss") item.expect_rule = -1;
            else void'(number_of(values[i], where, item.expect_rule));
          end else if (field != -1) begin
            fail(where, {"unknown key field ", names[i]});
          end
        end
        item.hdr = place_fields(fields, prof_offset[profile], prof_width[profile]);
        item.tuser = '0;
        item.tuser[2:0] = profile[2:0];
        keys.push_back(item);
      end
      $fclose(fd);
      return 1'b1;
    endfunction

    // Root, cut and base syntax helpers
    static function bit level_index(string text, string where, output int level, output int index);
      int colon;
      colon = find_char(text, ":");
      level = 0;
      index = 0;
      if (colon <= 0) begin
        fail(where, {"expected level:index, got ", text});
        return 1'b0;
      end
      return number_of(
          text.substr(0, colon - 1), where, level
      ) && number_of(
          text.substr(colon + 1, text.len() - 1), where, index
      );
    endfunction

    static function bit parse_cuts(tb_desc desc, string text, string where);
      string parts[$];
      int start;
      start = 0;
      for (int i = 0; i <= text.len(); i++)
      if (i == text.len() || text.getc(i) == ",") begin
        parts.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
      if (parts.size() > 3) begin
        fail(where, "more than three cuts");
        return 1'b0;
      end
      desc.cuts = parts.size();
      foreach (parts[c]) begin
        int colon;
        string name;
        big_t number;
        bit mapped;
        colon = find_char(parts[c], ":");
        if (colon <= 0) begin
          fail(where, {"bad cut ", parts[c]});
          return 1'b0;
        end
        name = parts[c].substr(0, colon - 1);
        desc.field_id[c] = field_by_name(name);
        if (desc.field_id[c] < 0) begin
          // A number names a field id directly (malformed-table tests)
          if (!parse_number(name, number)) begin
            fail(where, {"cut on a field this layout lacks: ", name});
            return 1'b0;
          end
          desc.field_id[c] = int'(number[2:0]);
        end
        if (desc.field_id[c] < NUM_FIELDS) begin
          if (!parse_field_value(
                  parts[c].substr(
                      colon + 1, parts[c].len() - 1
                  ),
                  desc.field_id[c],
                  desc.endpoint[c],
                  mapped
              )) begin
            fail(where, {"bad endpoint ", parts[c]});
            return 1'b0;
          end
        end else if (!parse_number(parts[c].substr(colon + 1, parts[c].len() - 1), number)) begin
          fail(where, {"bad endpoint ", parts[c]});
          return 1'b0;
        end else begin
          desc.endpoint[c] = number[127:0];
        end
      end
      return 1'b1;
    endfunction

    static function bit parse_children(tb_desc desc, string text, string where);
      int n;
      n = 0;
      for (int i = 0; i < text.len(); i++) begin
        if (text.getc(i) == ",") continue;
        if (n >= 8) begin
          fail(where, "more than eight children");
          return 1'b0;
        end
        case (text.getc(
            i
        ))
          "E": desc.child_type[n] = CHILD_E;
          "I": desc.child_type[n] = CHILD_I;
          "L": desc.child_type[n] = CHILD_L;
          "X": desc.child_type[n] = CHILD_X;
          default: begin
            fail(where, {"bad child type in ", text});
            return 1'b0;
          end
        endcase
        n++;
      end
      return 1'b1;
    endfunction

    static function int table_of(string text);
      case (text)
        "NODE": return 0;
        "BASE": return 1;
        "LEAF": return 2;
        "ROOT": return 3;
        "SLOT": return 4;
        "VIS": return 5;
        "ACTION": return 6;
        "OVF": return 7;
        "COUNTER": return 8;
        default: return -1;
      endcase
    endfunction

    static function int status_of(string text);
      case (text)
        "OK": return STS_OK;
        "OPCODE": return STS_OPCODE;
        "RANGE": return STS_RANGE;
        "LIVE_GEN": return STS_LIVE_GEN;
        "NOT_BUILT": return STS_NOT_BUILT;
        default: return -1;
      endcase
    endfunction

    // One descriptor line; null for a blank line, sets errors on a bad one
    static function tb_desc parse_desc(string line, string where);
      string tokens[$];
      string names[$];
      string values[$];
      tb_desc desc;
      bit content;
      bit has_nbase;
      bit has_lbase;
      big_t number;
      split_line(line, tokens);
      if (tokens.size() == 0) return null;
      if (!pairs(tokens, where, names, values)) return null;
      desc = new();
      desc.text = line;
      content = 1'b0;
      has_nbase = 1'b0;
      has_lbase = 1'b0;
      case (tokens[0])
        "NOP": desc.opcode = OPC_NOP;
        "NODE_WR": desc.opcode = OPC_NODE_WR;
        "LEAF_WR": desc.opcode = OPC_LEAF_WR;
        "RULE_WR": desc.opcode = OPC_RULE_WR;
        "ROOT_WR": desc.opcode = OPC_ROOT_WR;
        "OVF_WR": desc.opcode = OPC_OVF_WR;
        "ACT_WR": desc.opcode = OPC_ACT_WR;
        "COMMIT": desc.opcode = OPC_COMMIT;
        "CTR_RD": desc.opcode = OPC_CTR_RD;
        "TBL_RD": desc.opcode = OPC_TBL_RD;
        "RAW": begin
          desc.opcode   = -1;
          desc.raw_data = 1'b1;
        end
        default: begin
          fail(where, {"unknown descriptor ", tokens[0]});
          return null;
        end
      endcase

      if (desc.opcode == OPC_RULE_WR || desc.opcode == OPC_OVF_WR) begin
        desc.rule = new();
        if (!rule_pairs(desc.rule, names, values, where, content)) return null;
      end

      for (int i = 0; i < names.size(); i++) begin
        string name;
        string value;
        int scratch;
        name  = names[i];
        value = values[i];
        if (name == "tree") void'(number_of(value, where, desc.tree));
        else if (name == "gen") begin
          void'(number_of(value, where, scratch));
          desc.gen = scratch[0];
        end else if (name == "level" || name == "stage") void'(number_of(value, where, desc.stage));
        else if (name == "index" || (name == "bucket" && desc.opcode == OPC_RULE_WR))
          void'(number_of(value, where, desc.index));
        else if (name == "bucket") void'(number_of(value, where, desc.bucket));
        else if (name == "mask") void'(number_of(value, where, desc.slot_mask));
        else if (name == "ctr") void'(number_of(value, where, desc.index));
        else if (name == "clear") begin
          void'(number_of(value, where, scratch));
          desc.clear = scratch[0];
        end else if (name == "addr" || name == "rdbk_addr") begin
          void'(parse_number(value, number));
          desc.rdbk_addr = number[63:0];
        end else if (name == "table") begin
          desc.table_code = table_of(value);
          if (desc.table_code < 0) void'(number_of(value, where, desc.table_code));
        end else if (name == "cut") begin
          if (!parse_cuts(desc, value, where)) return null;
          desc.write_a = 1'b1;
        end else if (name == "child") begin
          if (!parse_children(desc, value, where)) return null;
          desc.write_a = 1'b1;
        end else if (name == "nbase") begin
          if (!level_index(value, where, desc.node_level, desc.node_index)) return null;
          has_nbase = 1'b1;
        end else if (name == "lbase") begin
          void'(number_of(value, where, desc.leaf_base));
          has_lbase = 1'b1;
        end else if (name == "vis") begin
          void'(number_of(value, where, desc.vis));
          desc.write_b = 1'b1;
        end else if (name == "valid" && (desc.opcode == OPC_RULE_WR || desc.opcode == OPC_OVF_WR) &&
                     !desc.raw_data) begin
          void'(number_of(value, where, scratch));
          if (scratch == 0) desc.rule.valid = 1'b0;
          content = 1'b1;
        end else if (name == "root") begin
          desc.write_b = 1'b1;
          if (value == "none") desc.root_valid = 1'b0;
          else if (value.len() > 5 && value.substr(0, 4) == "leaf:") begin
            desc.root_valid   = 1'b1;
            desc.root_is_leaf = 1'b1;
            void'(number_of(value.substr(5, value.len() - 1), where, desc.root_index));
          end else begin
            desc.root_valid = 1'b1;
            if (!level_index(value, where, desc.root_level, desc.root_index)) return null;
          end
        end else if (name == "rec") begin
          void'(parse_number(value, number));
          desc.act_rec = number[63:0];
          desc.write_a = 1'b1;
        end else if (name == "name" && desc.opcode == OPC_ACT_WR) begin
          // Recorded below, once index= and rec= are known
        end else if (name == "status") begin
          desc.expect_status = status_of(value);
          if (desc.expect_status < 0) void'(number_of(value, where, desc.expect_status));
        end else if (desc.raw_data) begin
          // Raw header fields
          void'(parse_number(value, number));
          case (name)
            "opcode":  desc.opcode = int'(number[7:0]);
            "write_a": desc.write_a = number[0];
            "write_b": desc.write_b = number[0];
            "data_a":  desc.data_a = number;
            "data_b":  desc.data_b = number[63:0];
            default: begin
              fail(where, {"unknown RAW field ", name});
              return null;
            end
          endcase
        end else if (desc.opcode != OPC_RULE_WR && desc.opcode != OPC_OVF_WR) begin
          fail(where, {"unknown name ", name});
          return null;
        end
      end
      if (desc.opcode == -1) desc.opcode = OPC_NOP;

      if (desc.opcode == OPC_ACT_WR)
        foreach (names[i])
        if (names[i] == "name") begin
          act_by_name[values[i]] = desc.index;
          rec_by_name[values[i]] = desc.act_rec;
          desc.act_name = values[i];
        end

      if (desc.opcode == OPC_NODE_WR && (has_nbase || has_lbase)) desc.write_b = 1'b1;
      if ((desc.opcode == OPC_RULE_WR || desc.opcode == OPC_OVF_WR) && content)
        desc.write_a = 1'b1;
      if (desc.opcode == OPC_LEAF_WR) desc.write_a = 1'b1;
      if ((desc.opcode == OPC_RULE_WR || desc.opcode == OPC_OVF_WR) && desc.rule != null &&
          desc.rule.act_index < 0 && content &&
          desc.rule.valid) begin
        fail(where, {"unknown action ", desc.rule.act_name});
        return null;
      end
      return desc;
    endfunction

    static function bit read_descs(string path, ref tb_desc descs[$]);
      int fd;
      string line;
      int number;
      int errors_before;
      tb_desc desc;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail(path, "cannot open");
        return 1'b0;
      end
      number = 0;
      errors_before = errors;
      while ($fgets(
          line, fd
      ) > 0) begin
        number++;
        desc = parse_desc(line, $sformatf("%s:%0d", path, number));
        if (errors != errors_before) begin
          $fclose(fd);
          return 1'b0;
        end
        if (desc != null) descs.push_back(desc);
      end
      $fclose(fd);
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Counter model
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bit [47:0] bytes;
    bit [39:0] packets;
  } ctr_pair_t;

  // ECC state of a stored word, also the ECC_INJECT value that leaves it so
  localparam int ECC_GOOD = 0;
  localparam int ECC_CORRECTED = 1;
  localparam int ECC_BAD = 2;

  // One read of a counter pair: CTR_RD reads both copies, TBL_RD one of them
  class tb_ctr_read;
    int index;
    bit both;
    int copy_sel;
    bit clear;
    int inject;
    bit done;
    longint done_cycle;
    bit [127:0] completion;
    bit [87:0] readback;
    bit settled;
    ctr_pair_t sum;
  endclass

  // One way in which the hits seen so far can fall around the reads of a copy
  // that are still open. A read "splits" the copy's stream of hits: it takes
  // the word at that point.
  class tb_ctr_hyp;
    ctr_pair_t value;
    int state;
    int splits;
    ctr_pair_t taken[$];
    int taken_state[$];

    function tb_ctr_hyp copy();
      tb_ctr_hyp other;
      other = new();
      other.value = value;
      other.state = state;
      other.splits = splits;
      other.taken = taken;
      other.taken_state = taken_state;
      return other;
    endfunction

    function string key();
      string text;
      text = $sformatf("%0d:%h:%0d", splits, value, state);
      foreach (taken[i]) text = {text, $sformatf(":%h/%0d", taken[i], taken_state[i])};
      return text;
    endfunction

    // An uncorrectable copy reads as zero. CTR_RD writes zero or the pair back,
    // with ECC_INJECT applied; TBL_RD writes back only a corrected word.
    function void split(tb_ctr_read read);
      taken.push_back(state == ECC_BAD ? ctr_pair_t'(0) : value);
      taken_state.push_back(state);
      if (read.both) begin
        if (read.clear || state == ECC_BAD) value = '0;
        state = read.inject;
      end else if (state == ECC_CORRECTED) begin
        state = ECC_GOOD;
      end
      splits++;
    endfunction
  endclass

  class tb_ctr_copy;
    tb_ctr_hyp hyps[$];
    tb_ctr_read reads[$];

    function new();
      tb_ctr_hyp first;
      first = new();
      first.value = '0;
      first.state = ECC_GOOD;
      first.splits = 0;
      hyps.push_back(first);
    endfunction

    // Keeps the hypotheses that explain this hit's result, trying every
    // number of open reads falling just before it. Returns "" when some do.
    function string hit(bit [15:0] length, bit [39:0] field, bit error_bit, bit search_error);
      tb_ctr_hyp next[$];
      bit seen[string];
      foreach (hyps[i]) begin
        for (int extra = 0; hyps[i].splits + extra <= reads.size(); extra++) begin
          tb_ctr_hyp candidate;
          string name;
          candidate = hyps[i].copy();
          for (int j = 0; j < extra; j++) candidate.split(reads[candidate.splits]);
          if (candidate.state == ECC_BAD) begin
            if (field != 40'd1 || !error_bit) continue;
            candidate.value.packets = 40'd1;
            candidate.value.bytes = 48'(length);
          end else begin
            if (field != candidate.value.packets + 40'd1 || error_bit != search_error) continue;
            candidate.value.packets += 40'd1;
            candidate.value.bytes += 48'(length);
          end
          candidate.state = ECC_GOOD;
          name = candidate.key();
          if (seen.exists(name)) continue;
          seen[name] = 1'b1;
          next.push_back(candidate);
        end
      end
      if (next.size() == 0) begin
        if (hyps[0].state == ECC_BAD)
          return $sformatf("hit %0d error %0d, expected a restart (hit 1, error 1)", field,
                           error_bit);
        return $sformatf("hit %0d error %0d, expected hit %0d error %0d%s", field, error_bit,
                         hyps[0].value.packets + 40'd1, search_error,
                         reads.size() > 0 ? " or a value after an open read" : "");
      end
      hyps = next;
      return "";
    endfunction

    // Takes the read at its latest possible point in every hypothesis that
    // has not taken it yet
    function void close(tb_ctr_read read);
      foreach (hyps[i]) if (hyps[i].splits == 0) hyps[i].split(read);
    endfunction

    // Drops the settled read from the hypotheses that agree with its result
    function void retire(bit keep[int]);
      tb_ctr_hyp next[$];
      bit seen[string];
      foreach (hyps[i]) begin
        string name;
        if (!keep.exists(i)) continue;
        void'(hyps[i].taken.pop_front());
        void'(hyps[i].taken_state.pop_front());
        hyps[i].splits--;
        name = hyps[i].key();
        if (seen.exists(name)) continue;
        seen[name] = 1'b1;
        next.push_back(hyps[i]);
      end
      hyps = next;
      void'(reads.pop_front());
    endfunction

    // Value and ECC state when every hypothesis agrees, with no read open
    function bit definite(output ctr_pair_t value, output int state);
      value = hyps[0].value;
      state = hyps[0].state;
      if (reads.size() != 0) return 1'b0;
      foreach (hyps[i]) if (hyps[i].value != value || hyps[i].state != state) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // Every counter pair in copies A (0) and B (1)
  class tb_counters;
    tb_ctr_copy copies[int];
    tb_ctr_read open[$];
    bit used[int];
    longint hits;
    longint reads_settled;

    function void reset();
      copies.delete();
      open.delete();
      used.delete();
    endfunction

    function tb_ctr_copy get(int index, int copy_sel);
      int name;
      name = 2 * index + copy_sel;
      if (!copies.exists(name)) copies[name] = new();
      return copies[name];
    endfunction

    function string hit(int index, int copy_sel, bit [15:0] length, bit [39:0] field,
                        bit error_bit, bit search_error);
      used[index] = 1'b1;
      hits++;
      return get(index, copy_sel).hit(length, field, error_bit, search_error);
    endfunction

    // A read placed on the ring; it may take effect from now on
    function tb_ctr_read add_read(int index, bit both, int copy_sel, bit clear, int inject);
      tb_ctr_read read;
      read = new();
      read.index = index;
      read.both = both;
      read.copy_sel = copy_sel;
      read.clear = clear;
      read.inject = inject;
      if (both || copy_sel == 0) get(index, 0).reads.push_back(read);
      if (both || copy_sel == 1) get(index, 1).reads.push_back(read);
      open.push_back(read);
      used[index] = 1'b1;
      return read;
    endfunction

    // Marks a copy's stored word, for tests that corrupt it another way
    function void set_state(int index, int copy_sel, int state);
      tb_ctr_copy entry;
      entry = get(index, copy_sel);
      foreach (entry.hyps[i]) entry.hyps[i].state = state;
    endfunction

    // Checks a finished read once no later hit can fall before it. Of the
    // hypotheses, only those that agree with the completion go on.
    function string settle(tb_ctr_read read);
      tb_ctr_copy copy_a;
      tb_ctr_copy copy_b;
      bit keep_a[int];
      bit keep_b[int];
      string allowed;
      int shown;
      read.settled = 1'b1;
      reads_settled++;
      if (open.size() > 0 && open[0] == read) void'(open.pop_front());
      copy_a = get(read.index, read.both ? 0 : read.copy_sel);
      copy_b = get(read.index, 1);
      if (copy_a.reads.size() == 0 || copy_a.reads[0] != read ||
          (read.both && (copy_b.reads.size() == 0 || copy_b.reads[0] != read)))
        return $sformatf("counter %0d: reads settled out of ring order", read.index);
      copy_a.close(read);
      allowed = "";
      shown = 0;
      if (read.both) begin
        copy_b.close(read);
        foreach (copy_a.hyps[i])
        foreach (copy_b.hyps[j]) begin
          ctr_pair_t sum;
          bit uncorrectable;
          bit corrected;
          sum.packets = copy_a.hyps[i].taken[0].packets + copy_b.hyps[j].taken[0].packets;
          sum.bytes = copy_a.hyps[i].taken[0].bytes + copy_b.hyps[j].taken[0].bytes;
          uncorrectable = copy_a.hyps[i].taken_state[0] == ECC_BAD ||
              copy_b.hyps[j].taken_state[0] == ECC_BAD;
          corrected = copy_a.hyps[i].taken_state[0] == ECC_CORRECTED ||
              copy_b.hyps[j].taken_state[0] == ECC_CORRECTED;
          // With one copy uncorrectable, ecc_corrected may go either way
          if (read.completion[79:40] == sum.packets && read.completion[127:80] == sum.bytes &&
              read.completion[33] == uncorrectable &&
              (uncorrectable || read.completion[32] == corrected)) begin
            keep_a[i] = 1'b1;
            keep_b[j] = 1'b1;
            read.sum = sum;
          end else if (shown < 4) begin
            allowed = {allowed, $sformatf(" (%0d, %0d, flags %0d%0d)", sum.packets, sum.bytes,
                                          uncorrectable, corrected)};
            shown++;
          end
        end
        if (keep_a.size() == 0)
          return $sformatf(
              "CTR_RD ctr=%0d clear=%0d: completion packets %0d bytes %0d flags %0d%0d, model allows%s",
              read.index, read.clear, read.completion[79:40], read.completion[127:80],
              read.completion[33], read.completion[32], allowed);
        copy_a.retire(keep_a);
        copy_b.retire(keep_b);
      end else begin
        foreach (copy_a.hyps[i]) begin
          bit uncorrectable;
          uncorrectable = copy_a.hyps[i].taken_state[0] == ECC_BAD;
          if (read.completion[33] == uncorrectable &&
              (uncorrectable || (read.completion[32] ==
                                 (copy_a.hyps[i].taken_state[0] == ECC_CORRECTED) &&
                                 read.readback == copy_a.hyps[i].taken[0])))
            keep_a[i] = 1'b1;
          else if (shown < 4) begin
            allowed = {allowed, $sformatf(" (%0d, %0d)", copy_a.hyps[i].taken[0].packets,
                                          copy_a.hyps[i].taken[0].bytes)};
            shown++;
          end
        end
        if (keep_a.size() == 0)
          return $sformatf(
              "TBL_RD COUNTER index %0d copy %0d: readback packets %0d bytes %0d flags %0d%0d, model allows%s",
              read.index, read.copy_sel, read.readback[39:0], read.readback[87:40],
              read.completion[33], read.completion[32], allowed);
        copy_a.retire(keep_a);
      end
      return "";
    endfunction

    // Sum of both copies once every hypothesis agrees
    function bit total(int index, output ctr_pair_t sum);
      ctr_pair_t value_a;
      ctr_pair_t value_b;
      int state_a;
      int state_b;
      bit sure;
      sure = get(index, 0).definite(value_a, state_a);
      sure &= get(index, 1).definite(value_b, state_b);
      sum.packets = value_a.packets + value_b.packets;
      sum.bytes = value_a.bytes + value_b.bytes;
      return sure;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  class tb_epoch;
    tb_rule rules[$];
    bit [63:0] actions[int];
    bit bad_action[int];
    tb_rule error_regions[$];  // keys inside any of these give an error result
    // Overflow entries visible in the epoch's generation, lowest entry first
    tb_rule ovf_rules[$];
    int ovf_index[$];
    bit ovf_error;
    int ovf_error_entry;
    bit ovf_corrected;
  endclass

  // What the model expects of one lookup besides the result word
  typedef struct {
    int rule_id;  // -1 miss, -3 error
    int counter;
    bit search_error;
    bit from_ovf;
    bit ovf_error;
    bit ovf_corrected;
  } lookup_info_t;

  class tb_model;
    tb_epoch epochs[$];
    tb_rule pending_rules[$];
    bit [63:0] pending_actions[int];
    bit pending_bad[int];
    tb_rule pending_errors[$];
    int default_action;
    int fail_counter;
    bit [63:0] fail_action;
    int prof_offset[NUM_PROFILE_REGS][MAX_FIELDS];
    int prof_width[NUM_PROFILE_REGS][MAX_FIELDS];
    tb_counters counters;
    // Action names as the ACT_WR descriptors placed so far set them. A case
    // file may reuse a name for another index in a later build, so names
    // resolve at each COMMIT from this map, not from the whole file.
    int act_names[string];
    // Overflow bank as written: slot words, and visibility bits at 2 * entry + gen
    tb_rule ovf_slot[int];
    int ovf_slot_state[int];
    bit ovf_vis[int];
    int ovf_vis_state[int];

    function new();
      counters = new();
      reset();
    endfunction

    // State after a reset: epoch 0 with empty tables
    function void reset();
      tb_epoch first;
      epochs.delete();
      pending_rules.delete();
      pending_actions.delete();
      pending_bad.delete();
      pending_errors.delete();
      ovf_slot.delete();
      ovf_slot_state.delete();
      ovf_vis.delete();
      ovf_vis_state.delete();
      act_names.delete();
      counters.reset();
      default_action = 0;
      fail_counter = 0;
      fail_action = '0;
      for (int p = 0; p < NUM_PROFILE_REGS; p++)
      for (int f = 0; f < MAX_FIELDS; f++) begin
        prof_offset[p][f] = (f < NUM_FIELDS) ? key_offset(f) : 0;
        prof_width[p][f]  = (f < NUM_FIELDS) ? field_width(f) : 0;
      end
      first = new();
      epochs.push_back(first);
    endfunction

    function int current_epoch();
      return epochs.size() - 1;
    endfunction

    function void set_rules(tb_rule rules[$]);
      pending_rules.delete();
      foreach (rules[i]) pending_rules.push_back(rules[i].copy());
    endfunction

    function void write_action(int index, bit [63:0] rec, bit bad);
      pending_actions[index] = rec;
      if (bad) pending_bad[index] = 1'b1;
      else if (pending_bad.exists(index)) pending_bad.delete(index);
    endfunction

    // OVF_WR that the engine executes; state is the ECC state it stores
    function void write_ovf(int entry, bit write_a, tb_rule rule, bit write_b, bit gen, bit vis,
                            int state);
      if (write_a) begin
        ovf_slot[entry] = (rule == null) ? null : rule.copy();
        ovf_slot_state[entry] = state;
      end
      if (write_b) begin
        ovf_vis[2*entry+gen] = vis;
        ovf_vis_state[2*entry+gen] = state;
      end
    endfunction

    function int ovf_state(int name, bit slot);
      if (slot) return ovf_slot_state.exists(name) ? ovf_slot_state[name] : ECC_GOOD;
      return ovf_vis_state.exists(name) ? ovf_vis_state[name] : ECC_GOOD;
    endfunction

    // Entries that keys of generation gen see. An uncorrectable entry fails
    // every key of a generation in which it is visible, and an uncorrectable
    // visibility bit counts as set.
    function void ovf_snapshot(tb_epoch next, bit gen);
      next.ovf_error = 1'b0;
      next.ovf_error_entry = -1;
      next.ovf_corrected = 1'b0;
      for (int entry = 0; entry < tb_build::ovf_entries; entry++) begin
        bit vis;
        bit visible;
        bit bad;
        bit corrected;
        vis = ovf_vis.exists(2 * entry + gen) && ovf_vis[2*entry+gen];
        visible = vis || ovf_state(2 * entry + gen, 1'b0) == ECC_BAD;
        bad = ovf_state(entry, 1'b1) == ECC_BAD || ovf_state(2 * entry, 1'b0) == ECC_BAD ||
            ovf_state(2 * entry + 1, 1'b0) == ECC_BAD;
        corrected = ovf_state(entry, 1'b1) == ECC_CORRECTED ||
            ovf_state(2 * entry, 1'b0) == ECC_CORRECTED ||
            ovf_state(2 * entry + 1, 1'b0) == ECC_CORRECTED;
        if (bad && visible) begin
          if (!next.ovf_error) next.ovf_error_entry = entry;
          next.ovf_error = 1'b1;
        end else if (vis) begin
          if (corrected) next.ovf_corrected = 1'b1;
          if (ovf_slot.exists(entry) && ovf_slot[entry] != null && ovf_slot[entry].valid) begin
            next.ovf_rules.push_back(ovf_slot[entry].copy());
            next.ovf_index.push_back(entry);
          end
        end
      end
    endfunction

    // A COMMIT starts the next epoch with the pending rule set and actions.
    // Names still unresolved take the index of the ACT_WR that named them.
    function int commit();
      tb_epoch next;
      next = new();
      foreach (pending_rules[i]) begin
        tb_rule rule;
        rule = pending_rules[i].copy();
        if (rule.act_index < 0 && act_names.exists(rule.act_name))
          rule.act_index = act_names[rule.act_name];
        else if (rule.act_index < 0 && tb_text::act_by_name.exists(rule.act_name))
          rule.act_index = tb_text::act_by_name[rule.act_name];
        if (rule.act_index < 0) begin
          $display("ERROR model: rule %0d names unknown action '%s'", rule.id, rule.act_name);
          tb_text::errors++;
        end
        next.rules.push_back(rule);
      end
      next.actions = pending_actions;
      next.bad_action = pending_bad;
      foreach (pending_errors[i]) next.error_regions.push_back(pending_errors[i]);
      ovf_snapshot(next, epochs.size() % 2 == 1);
      epochs.push_back(next);
      return epochs.size() - 1;
    endfunction

    function void extract(big_t hdr, int profile, output field_t fields[MAX_FIELDS]);
      for (int f = 0; f < MAX_FIELDS; f++) begin
        fields[f] = '0;
        if (f >= NUM_FIELDS) continue;
        for (int b = 0; b < prof_width[profile][f] && b < field_width(f); b++)
        if (prof_offset[profile][f] + b < HDR_BITS) fields[f][b] = hdr[prof_offset[profile][f]+b];
      end
    endfunction

    function bit [63:0] action_rec(tb_epoch ep, int index);
      if (ep.actions.exists(index)) return ep.actions[index];
      return '0;
    endfunction

    static function bit better(tb_rule a, tb_rule b);
      return a.prio < b.prio || (a.prio == b.prio && a.id < b.id);
    endfunction

    // Expected result word of a key in one epoch, with the hit field zero
    function result_bits_t lookup_info(big_t hdr, bit [50:0] tuser, int epoch,
                                       output lookup_info_t info);
      tb_epoch ep;
      field_t fields[MAX_FIELDS];
      tb_rule winner;
      int bank;
      bit error;
      int act;
      result_bits_t word;
      ep = epochs[epoch];
      extract(hdr, int'(tuser[2:0]), fields);
      winner = null;
      foreach (ep.rules[i]) begin
        if (!ep.rules[i].covers(fields)) continue;
        if (winner == null || better(ep.rules[i], winner)) winner = ep.rules[i];
      end

      // The bank counts as one more tree after the last, so it wins only when strictly better
      bank = -1;
      foreach (ep.ovf_rules[i]) begin
        if (!ep.ovf_rules[i].covers(fields)) continue;
        if (bank < 0 || better(ep.ovf_rules[i], ep.ovf_rules[bank])) bank = i;
      end
      info.from_ovf = 1'b0;
      if (bank >= 0 && (winner == null || better(ep.ovf_rules[bank], winner))) begin
        winner = ep.ovf_rules[bank];
        info.from_ovf = 1'b1;
      end

      error = ep.ovf_error;
      foreach (ep.error_regions[i]) if (ep.error_regions[i].covers(fields)) error = 1'b1;
      act = (winner != null) ? winner.act_index : default_action;
      if (ep.bad_action.exists(act)) error = 1'b1;
      info.search_error = error;
      info.ovf_error = ep.ovf_error;
      info.ovf_corrected = ep.ovf_corrected && !error;
      word = '0;
      word[2] = epoch[0];
      word[63:32] = tuser[50:19];
      if (error) begin
        word[1] = 1'b1;
        word[127:64] = fail_action;
        info.rule_id = -3;
        info.counter = fail_counter;
      end else begin
        word[0] = winner != null;
        word[23:8] = (winner != null) ? winner.id[15:0] : 16'd0;
        word[127:64] = action_rec(ep, act);
        info.rule_id = (winner != null) ? winner.id : -1;
        info.counter = act;
      end
      return word;
    endfunction

    function result_bits_t lookup(big_t hdr, bit [50:0] tuser, int epoch, output int rule_id);
      lookup_info_t info;
      result_bits_t word;
      word = lookup_info(hdr, tuser, epoch, info);
      rule_id = info.rule_id;
      return word;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard: one result per key, in key order, epochs that never go back
  // ---------------------------------------------------------------------------
  typedef struct {
    big_t hdr;
    bit [50:0] tuser;
    longint accept_cycle;
    int epoch_low;
    int expect_rule;
  } sb_item_t;

  localparam result_bits_t HIT_FIELD = {24'd0, {40{1'b1}}, 128'd0};

  class tb_scoreboard;
    tb_model model;
    sb_item_t pending[$];
    int last_epoch;
    int commits_done;  // COMMIT completions seen by the host
    int commits_rung;  // COMMIT descriptors behind a doorbell
    longint reset_cycle;  // cycle number of the edge before edge 0
    longint checks;
    longint errors;
    longint results;
    longint result_checks;
    longint keys;
    longint from_ovf;
    longint ovf_errors;
    longint counter_errors;
    int max_errors_shown;
    bit latency_on;
    longint latency_min;
    longint latency_max;
    longint latency_count;

    // Cover counts, read by the cover points of the testbench
    longint generation_choices;
    longint order_choices;
    longint wildcard_leaf_hits;
    longint counter_sum_checks;

    // One bit per key leaving the last tree: it took a depth-one leaf
    static bit depth_one_walks[$];

    // Action records that the host rewrote while keys of the current epoch
    // could read them. A key accepted up to in_place_until may see the
    // epoch's record or the new one, and a later key only the new one.
    bit [63:0] in_place_record[int];
    longint in_place_until[int];

    // A write of DEFAULT_ACTION or FAIL_ACTION with keys in flight. A key
    // accepted up to reg_old_until may show the values before the write
    // (reg_old_*), and only a key accepted from reg_new_from on may show
    // the model's. reg_seen counts the results that the two tell apart, by
    // the values shown (0 old, 1 new) and whether the key could show both.
    int reg_old_default;
    bit [63:0] reg_old_fail;
    longint reg_old_until;
    longint reg_new_from;
    longint reg_seen[2][2];

    function new(tb_model model_in);
      model = model_in;
      max_errors_shown = 20;
      reset();
    endfunction

    function void reset();
      pending.delete();
      depth_one_walks.delete();
      in_place_record.delete();
      in_place_until.delete();
      reg_old_until = -1;
      reg_new_from = 0;
      reg_seen = '{'{0, 0}, '{0, 0}};
      last_epoch = 0;
      commits_done = 0;
      commits_rung = 0;
      latency_min = -1;
      latency_max = -1;
      latency_count = 0;
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= max_errors_shown) $display("ERROR check: %s", what);
      end
    endfunction

    function bit full_wildcard(tb_epoch epoch, int rule_id);
      foreach (epoch.rules[i]) begin
        if (epoch.rules[i].id != rule_id) continue;
        for (int f = 0; f < NUM_FIELDS; f++) begin
          case (FIELD_MATCH[f])
            MATCH_PREFIX: if (epoch.rules[i].op_b[f] != '0) return 1'b0;
            MATCH_RANGE:
            if (epoch.rules[i].op_a[f] != '0 ||
                epoch.rules[i].op_b[f] != width_mask(field_width(f)))
              return 1'b0;
            default: if (epoch.rules[i].op_b[f] != '0) return 1'b0;
          endcase
        end
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Expected word with the register values of one side of a write
    function result_bits_t reg_lookup(bit old_side, sb_item_t item, int epoch,
                                      output lookup_info_t info);
      result_bits_t word;
      int keep_default;
      bit [63:0] keep_fail;
      if (!old_side) return model.lookup_info(item.hdr, item.tuser, epoch, info);
      keep_default = model.default_action;
      keep_fail = model.fail_action;
      model.default_action = reg_old_default;
      model.fail_action = reg_old_fail;
      word = model.lookup_info(item.hdr, item.tuser, epoch, info);
      model.default_action = keep_default;
      model.fail_action = keep_fail;
      return word;
    endfunction

    // Copy of a key accepted in this cycle: the parity of its edge number
    function int copy_of(longint cycle);
      return int'((cycle - reset_cycle - 1) % 2);
    endfunction

    function void key_accepted(big_t hdr, bit [50:0] tuser, longint cycle, int expect_rule);
      sb_item_t item;
      item.hdr = hdr;
      item.tuser = tuser;
      item.accept_cycle = cycle;
      item.epoch_low = commits_done;
      item.expect_rule = expect_rule;
      pending.push_back(item);
      keys++;
    endfunction

    // Counter reads whose completion is in and whose hits are all seen
    function void settle_reads();
      while (model.counters.open.size() > 0) begin
        tb_ctr_read read;
        string why;
        read = model.counters.open[0];
        if (!read.done) return;
        if (pending.size() > 0 && pending[0].accept_cycle <= read.done_cycle) return;
        why = model.counters.settle(read);
        check(why == "", why);
      end
    endfunction

    function void result_seen(result_bits_t word, longint cycle);
      sb_item_t item;
      int low;
      int matched;
      lookup_info_t info;
      lookup_info_t matched_info;
      result_bits_t expected;
      result_bits_t compare;
      result_bits_t first_expected;
      bit depth_one;
      bit matched_old;
      results++;
      if (pending.size() == 0) begin
        check(1'b0, $sformatf("result with no key outstanding: %h", word));
        return;
      end
      item = pending.pop_front();
      depth_one = depth_one_walks.size() > 0 && depth_one_walks.pop_front();
      if (latency_on) begin
        longint latency;
        latency = cycle - item.accept_cycle;
        if (latency_min < 0 || latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        latency_count++;
      end
      low = (item.epoch_low > last_epoch) ? item.epoch_low : last_epoch;
      matched = -1;
      matched_old = 1'b0;
      first_expected = '0;
      result_checks++;
      for (int e = low; e <= commits_rung && e < model.epochs.size(); e++) begin
        if (e[0] != word[2]) continue;
        for (int side = 0; side < 2; side++) begin
          if (side == 0 && item.accept_cycle < reg_new_from) continue;
          if (side == 1 && item.accept_cycle > reg_old_until) continue;
          expected = reg_lookup(side == 1, item, e, info);
          if (in_place_record.exists(info.counter) && !expected[1]) begin
            result_bits_t fresh;
            result_bits_t seen;
            fresh = expected;
            fresh[127:64] = in_place_record[info.counter];
            seen = word & ~HIT_FIELD;
            seen[1] = 1'b0;
            if (item.accept_cycle > in_place_until[info.counter] || seen == fresh) expected = fresh;
          end
          // The hit field, and the error bit of a counter error, are checked
          // against the counter model below
          compare = word & ~HIT_FIELD;
          if (!expected[1]) compare[1] = 1'b0;
          if (matched == -1) first_expected = expected;
          if (matched < 0 && expected == compare) begin
            matched = e;
            matched_info = info;
            matched_old = side == 1;
            if (item.expect_rule != -2)
              check(item.expect_rule == info.rule_id, $sformatf(
                    "key %0d: model gives rule %0d where the case expects %0d",
                    results - 1,
                    info.rule_id,
                    item.expect_rule
                    ));
          end
          if (matched == -1) matched = -2;
        end
      end
      if (matched == -1) begin
        check(1'b0, $sformatf(
              "result %0d: gen %0d is no epoch in force in [%0d, %0d] (flow tag %h)",
              results - 1,
              word[2],
              low,
              commits_rung,
              word[63:32]
              ));
        return;
      end
      check(matched >= 0, $sformatf(
            "result %0d: seen %h expected %h (hit field aside; flow tag %h, profile %0d, epochs %0d..%0d)",
            results - 1,
            word,
            first_expected,
            item.tuser[50:19],
            item.tuser[2:0],
            low,
            commits_rung
            ));
      if (matched < 0) return;
      if (low < commits_rung) generation_choices++;
      if (pending.size() > 0) order_choices++;
      if (depth_one && word[0] && matched_info.rule_id >= 0 &&
          full_wildcard(model.epochs[matched], matched_info.rule_id))
        wildcard_leaf_hits++;
      last_epoch = matched;
      if (reg_old_until >= 0) begin
        lookup_info_t other_info;
        if (reg_lookup(!matched_old, item, matched, other_info) !=
            reg_lookup(matched_old, item, matched, other_info))
          reg_seen[!matched_old][item.accept_cycle >= reg_new_from &&
                                 item.accept_cycle <= reg_old_until]++;
      end
      if (matched_info.from_ovf) from_ovf++;
      if (matched_info.ovf_error) ovf_errors++;
      if (word[1] && !matched_info.search_error) counter_errors++;
      begin
        string why;
        int copy_sel;
        copy_sel = copy_of(item.accept_cycle);
        why = model.counters.hit(matched_info.counter, copy_sel, item.tuser[18:3], word[167:128],
                                 word[1], matched_info.search_error);
        check(why == "", $sformatf(
              "result %0d (flow tag %h, counter %0d copy %s): %s",
              results - 1,
              item.tuser[50:19],
              matched_info.counter,
              copy_sel == 0 ? "A" : "B",
              why
              ));
      end
      settle_reads();
    endfunction
  endclass

endpackage

// Prefix set, node images and lookups of one label table

typedef bit [`ARD_LINE_W-1:0] line_t;
typedef bit [`ARD_LBL_LEAF_NODE_W-1:0] node_t;
typedef bit [`ARD_LBL_LEAF_W-1:0] leaf_t;

class label_set;
  localparam int LINE_W = `ARD_LINE_W;
  localparam int LEVELS = `ARD_LBL_LEVELS;
  localparam int BOUNDS = `ARD_LBL_BOUNDS;
  localparam int WAYS = `ARD_LBL_WAYS;
  localparam int LEAF_W = `ARD_LBL_LEAF_W;
  localparam int LEAVES = `ARD_LBL_L4_NODES * `ARD_LBL_WAYS;
  localparam int MAX_PREFIXES = 2048;
  localparam leaf_t UNCOVERED = leaf_t'(1) << `ARD_LABEL_W;

  // An IPv4 line is zero below the family bit and 32 address bits
  localparam int V4_TAIL_MSB = LINE_W - 1 - 1 - 32;

  string name;

  // Prefixes as (value, length in line bits, leaf); the wildcard has length 0
  line_t prefix_value[$];
  int prefix_length[$];
  leaf_t prefix_leaf[$];
  line_t prefix_mask[$];
  int longest_first[$];
  bit known[string];

  // Node images by level, and the lookups with their expected leaves
  node_t image[LEVELS][];
  line_t lookup_line[$];
  leaf_t lookup_leaf[$];

  function new(string set_name);
    name = set_name;
    image[0] = new[`ARD_LBL_L1_NODES];
    image[1] = new[`ARD_LBL_L2_NODES];
    image[2] = new[`ARD_LBL_L3_NODES];
    image[3] = new[`ARD_LBL_L4_NODES];
  endfunction

  static function line_t line_mask(int length);
    if (length == 0) return '0;
    return ~((line_t'(1) << (LINE_W - length)) - line_t'(1));
  endfunction

  static function line_t random_line();
    line_t line;
    for (int word = 0; word < (LINE_W + 31) / 32; word++) begin
      line = (line << 32) | line_t'($urandom());
    end
    return line;
  endfunction

  // A prefix covers the family bit and its address bits
  static function int line_length(int address_length);
    return 1 + address_length;
  endfunction

  function bit add_prefix(line_t value, int length);
    line_t masked = value & line_mask(length);
    string id = $sformatf("%0d/%0h", length, masked);
    if (known.exists(id) || prefix_value.size() >= MAX_PREFIXES) return 0;
    known[id] = 1;
    prefix_value.push_back(masked);
    prefix_length.push_back(length);
    prefix_leaf.push_back('0);
    prefix_mask.push_back(line_mask(length));
    return 1;
  endfunction

  function line_t family_line(bit family);
    line_t line = random_line();
    line[LINE_W-1] = family;
    if (!family) line[V4_TAIL_MSB:0] = '0;
    return line;
  endfunction

  function int random_length(bit family);
    int choice = $urandom_range(99);
    if (family) begin
      if (choice < 2) return line_length($urandom_range(1, 16));
      if (choice < 80) return line_length($urandom_range(17, 64));
      return line_length($urandom_range(65, 128));
    end
    if (choice < 1) return line_length($urandom_range(1, 7));
    return line_length($urandom_range(8, 32));
  endfunction

  function bit overlaps(line_t value, int length);
    for (int index = 0; index < prefix_value.size(); index++) begin
      int shorter = prefix_length[index] < length ? prefix_length[index] : length;
      line_t mask = line_mask(shorter);
      if ((prefix_value[index] & mask) == (value & mask)) return 1;
    end
    return 0;
  endfunction

  // Build a prefix set of one of the test modes
  function void generate_set(string mode, int count);
    int tries = 0;
    if (mode == "wild") void'(add_prefix('0, 0));
    while (prefix_value.size() < count && tries < 50 * count) begin
      bit family;
      tries++;
      case (mode)
        "v4": family = 0;
        "v6": family = 1;
        default: family = bit'($urandom_range(1));
      endcase
      if (mode == "nested") begin
        line_t base = family_line(family);
        int length = line_length($urandom_range(0, family ? 24 : 8));
        int limit = line_length(family ? 128 : 32);
        while (length <= limit && prefix_value.size() < count) begin
          void'(add_prefix(base, length));
          length += $urandom_range(1, family ? 16 : 4);
        end
      end else if (mode == "disjoint") begin
        line_t value = family_line(family);
        int length = random_length(family);
        if (!overlaps(value, length)) void'(add_prefix(value, length));
      end else begin
        void'(add_prefix(family_line(family), random_length(family)));
      end
    end
    if (prefix_value.size() != count) begin
      $fatal(1, "%s: built %0d of %0d prefixes in mode %s", name, prefix_value.size(), count, mode);
    end
    assign_labels();
  endfunction

  // Give every prefix its own label in shuffled order, and order the search
  function void assign_labels();
    int label[$];
    for (int index = 0; index < prefix_value.size(); index++) label.push_back(index);
    label.shuffle();
    foreach (prefix_leaf[index]) prefix_leaf[index] = leaf_t'(label[index]);
    longest_first = label;
    longest_first.rsort() with (prefix_length[item]);
  endfunction

  // Reference result: linear search over the prefixes, longest first
  function leaf_t longest_match(line_t line);
    foreach (longest_first[position]) begin
      int index = longest_first[position];
      if ((line & prefix_mask[index]) == prefix_value[index]) return prefix_leaf[index];
    end
    return UNCOVERED;
  endfunction

  // Cut the line space at every prefix edge and lay the intervals out as a
  // complete nine-way tree. Unused boundaries are all ones and unused leaves
  // repeat the last interval, so the top line still lands correctly.
  function void compile();
    line_t points[$];
    line_t start[$];
    leaf_t leaf[];
    int span;

    points.push_back('0);
    foreach (prefix_value[index]) begin
      line_t last = prefix_value[index] | ~line_mask(prefix_length[index]);
      points.push_back(prefix_value[index]);
      if (last != '1) points.push_back(last + line_t'(1));
    end
    points.sort();
    foreach (points[index]) begin
      if (index == 0 || points[index] != points[index-1]) start.push_back(points[index]);
    end
    if (start.size() > LEAVES) $fatal(1, "%s: %0d intervals do not fit", name, start.size());

    leaf = new[LEAVES];
    foreach (leaf[index]) begin
      leaf[index] = index < start.size() ? longest_match(start[index]) : leaf[start.size()-1];
    end

    span = LEAVES;
    for (int level = 0; level < LEVELS; level++) begin
      span = span / WAYS;
      for (int node = 0; node < image[level].size(); node++) begin
        node_t word = '0;
        for (int bound = 0; bound < BOUNDS; bound++) begin
          int first = (node * WAYS + bound + 1) * span;
          word[bound*LINE_W+:LINE_W] = first < start.size() ? start[first] : '1;
        end
        if (level == LEVELS - 1) begin
          for (int way = 0; way < WAYS; way++) begin
            word[BOUNDS*LINE_W+way*LEAF_W+:LEAF_W] = leaf[node*WAYS+way];
          end
        end
        image[level][node] = word;
      end
    end
  endfunction

  function void add_lookup(line_t line);
    lookup_line.push_back(line);
    lookup_leaf.push_back(longest_match(line));
  endfunction

  // Lookups at every prefix edge and its neighbours, then random lines
  function void make_lookups(int random_count);
    foreach (prefix_value[index]) begin
      line_t first = prefix_value[index];
      line_t last = first | ~line_mask(prefix_length[index]);
      add_lookup(first);
      add_lookup(last);
      if (first != '0) add_lookup(first - line_t'(1));
      if (last != '1) add_lookup(last + line_t'(1));
      if (!first[LINE_W-1] && first != '0) begin
        line_t below = first - line_t'(1);
        line_t top = last;
        below[V4_TAIL_MSB:0] = '0;
        top[V4_TAIL_MSB:0]   = '0;
        add_lookup(below);
        add_lookup(top);
      end
    end
    add_lookup('0);
    add_lookup('1);
    for (int count = 0; count < random_count; count++) begin
      if (count % 2 == 0 || prefix_value.size() == 0) begin
        add_lookup(family_line(bit'($urandom_range(1))));
      end else begin
        int index = $urandom_range(prefix_value.size() - 1);
        line_t mask = line_mask(prefix_length[index]);
        add_lookup(prefix_value[index] | (random_line() & ~mask));
      end
    end
  endfunction

  // Open a compiler output file, failing the test if it is missing
  function int open_file(string dir, string file_name);
    string path = $sformatf("%s/%s", dir, file_name);
    int file = $fopen(path, "r");
    if (file == 0) $fatal(1, "%s: cannot open %s", name, path);
    return file;
  endfunction

  // Read the table compiler's output: level1.hex .. level4.hex and
  // lookups.hex. Every line must parse, and every level must be complete.
  function void load_model(string dir);
    string text;
    line_t line;
    leaf_t leaf;
    node_t node;
    int file;
    int count;

    for (int level = 0; level < LEVELS; level++) begin
      file  = open_file(dir, $sformatf("level%0d.hex", level + 1));
      count = 0;
      while ($fgets(
          text, file
      ) != 0) begin
        if (text.len() <= 1) continue;
        if ($sscanf(text, "%h", node) != 1 || count >= image[level].size()) begin
          $fatal(1, "%s: level %0d line %0d does not parse", name, level + 1, count + 1);
        end
        image[level][count] = node;
        count++;
      end
      $fclose(file);
      if (count != image[level].size()) begin
        $fatal(1, "%s: level %0d has %0d of %0d nodes", name, level + 1, count,
               image[level].size());
      end
    end

    file = open_file(dir, "lookups.hex");
    while ($fgets(
        text, file
    ) != 0) begin
      if (text.len() <= 1) continue;
      if ($sscanf(text, "%h %h", line, leaf) != 2) begin
        $fatal(1, "%s: lookup line %0d does not parse", name, lookup_line.size() + 1);
      end
      lookup_line.push_back(line);
      lookup_leaf.push_back(leaf);
    end
    $fclose(file);
    if (lookup_line.size() == 0) $fatal(1, "%s: no lookups in %s", name, dir);
  endfunction

endclass

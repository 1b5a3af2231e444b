// Control path testbench definitions

package kur_ctrl_tb_pkg;

  // Check tally
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  string case_name = "none";
  longint unsigned cycle = 0;

  function automatic void check(bit condition, string message);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("FAIL: [%s] cycle %0d: %s", case_name, cycle, message);
    end
  endfunction

  function automatic void check_eq(longint unsigned actual, longint unsigned expected, string what);
    check(actual == expected, $sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
  endfunction

  // Private xorshift generator so a seed gives the same run everywhere
  longint unsigned random_state = 64'h1234_5678_9ABC_DEF1;

  function automatic void seed(longint unsigned value);
    random_state = value ^ 64'h9E37_79B9_7F4A_7C15;
    if (random_state == 0) random_state = 1;
  endfunction

  function automatic int unsigned next_random();
    longint unsigned product;
    random_state = random_state ^ (random_state >> 12);
    random_state = random_state ^ (random_state << 25);
    random_state = random_state ^ (random_state >> 27);
    product = random_state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + next_random() % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return (next_random() % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptor as software writes it
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned tag;
    int unsigned flags;
    int unsigned layers;
    int unsigned antennas;
    int unsigned tuple;
    int unsigned mods;
    int unsigned vectors;
    int unsigned group;
    int unsigned reserved_0e;
    longint unsigned chan_base;
    int unsigned chan_stride;
    int unsigned n0;
    int unsigned rho;
    int unsigned llr_scale;
    int unsigned llr_clip;
    int unsigned reserved_27;
    int unsigned base_budget;
    int unsigned credit_limit;
    int unsigned beta;
    int unsigned pivot_threshold;
    logic [127:0] reserved_30;
  } desc_t;

  function automatic desc_t default_desc(int unsigned tag);
    desc_t desc;
    desc.tag = tag;
    desc.flags = 0;
    desc.layers = 4;
    desc.antennas = 16;
    desc.tuple = 8;
    desc.mods = 16'h00AA;
    desc.vectors = 12;
    desc.group = 8;
    desc.reserved_0e = 0;
    desc.chan_base = 64'h0000_0001_0000_0000;
    desc.chan_stride = 32'h400;
    desc.n0 = 256;
    desc.rho = 0;
    desc.llr_scale = 256;
    desc.llr_clip = 100;
    desc.reserved_27 = 0;
    desc.base_budget = 32;
    desc.credit_limit = 8;
    desc.beta = 1 << 14;
    desc.pivot_threshold = 10;
    desc.reserved_30 = '0;
    return desc;
  endfunction

  // Place a field of the given byte width at its byte offset
  function automatic void put(inout logic [511:0] image, input int unsigned offset,
                              input int unsigned bytes, input longint unsigned value);
    for (int unsigned b = 0; b < bytes; b++) begin
      image[8*(offset+b)+:8] = value[8*b+:8];
    end
  endfunction

  function automatic logic [511:0] pack_desc(desc_t desc);
    logic [511:0] image = '0;
    put(image, 'h00, 2, desc.tag);
    put(image, 'h02, 1, desc.flags);
    put(image, 'h03, 1, desc.layers);
    put(image, 'h04, 1, desc.antennas);
    put(image, 'h05, 1, desc.tuple);
    put(image, 'h06, 2, desc.mods);
    put(image, 'h08, 4, desc.vectors);
    put(image, 'h0C, 2, desc.group);
    put(image, 'h0E, 2, desc.reserved_0e);
    put(image, 'h10, 8, desc.chan_base);
    put(image, 'h18, 4, desc.chan_stride);
    put(image, 'h1C, 4, desc.n0);
    put(image, 'h20, 4, desc.rho);
    put(image, 'h24, 2, desc.llr_scale);
    put(image, 'h26, 1, desc.llr_clip);
    put(image, 'h27, 1, desc.reserved_27);
    put(image, 'h28, 2, desc.base_budget);
    put(image, 'h2A, 2, desc.credit_limit);
    put(image, 'h2C, 2, desc.beta);
    put(image, 'h2E, 2, desc.pivot_threshold);
    image[8*'h30+:128] = desc.reserved_30;
    return image;
  endfunction

  // Descriptor image as the fields software wrote
  function automatic longint unsigned get(logic [511:0] image, int unsigned offset,
                                          int unsigned bytes);
    longint unsigned value = 0;
    for (int unsigned b = 0; b < bytes; b++) value[8*b+:8] = image[8*(offset+b)+:8];
    return value;
  endfunction

  function automatic desc_t unpack_desc(logic [511:0] image);
    desc_t desc;
    desc.tag = get(image, 'h00, 2);
    desc.flags = get(image, 'h02, 1);
    desc.layers = get(image, 'h03, 1);
    desc.antennas = get(image, 'h04, 1);
    desc.tuple = get(image, 'h05, 1);
    desc.mods = get(image, 'h06, 2);
    desc.vectors = get(image, 'h08, 4);
    desc.group = get(image, 'h0C, 2);
    desc.reserved_0e = get(image, 'h0E, 2);
    desc.chan_base = get(image, 'h10, 8);
    desc.chan_stride = get(image, 'h18, 4);
    desc.n0 = get(image, 'h1C, 4);
    desc.rho = get(image, 'h20, 4);
    desc.llr_scale = get(image, 'h24, 2);
    desc.llr_clip = get(image, 'h26, 1);
    desc.reserved_27 = get(image, 'h27, 1);
    desc.base_budget = get(image, 'h28, 2);
    desc.credit_limit = get(image, 'h2A, 2);
    desc.beta = get(image, 'h2C, 2);
    desc.pivot_threshold = get(image, 'h2E, 2);
    desc.reserved_30 = image[8*'h30+:128];
    return desc;
  endfunction

  // Flag bits of the descriptor and the completion record
  localparam int unsigned FlagDownlink = 1;
  localparam int unsigned FlagPrior = 2;
  localparam int unsigned FlagPosterior = 4;

  // Malformed rules of the descriptor table
  function automatic bit malformed(desc_t desc);
    bit uplink = (desc.flags & FlagDownlink) == 0;
    bit bad = 0;
    if ((desc.flags >> 3) != 0) bad = 1;
    if ((desc.flags & FlagPrior) != 0 && !uplink) bad = 1;
    if ((desc.flags & FlagPosterior) != 0 && (desc.flags & FlagPrior) == 0) bad = 1;
    if (desc.layers < 1 || desc.layers > 8) bad = 1;
    if (desc.antennas < 8 || desc.antennas > 32) bad = 1;
    if (desc.vectors < 1 || desc.vectors > 24'hFF_FFFF) bad = 1;
    if (desc.group == 0) bad = 1;
    if (desc.reserved_0e != 0) bad = 1;
    if (desc.chan_base % 32 != 0) bad = 1;
    if (desc.chan_stride % 32 != 0) bad = 1;
    if (desc.reserved_27 != 0) bad = 1;
    if (desc.reserved_30 != 0) bad = 1;
    if (uplink) begin
      if (desc.tuple < 1 || desc.tuple > 16) bad = 1;
      if (desc.layers < 8 && (desc.mods >> (2 * desc.layers)) != 0) bad = 1;
      if (desc.n0 == 0) bad = 1;
      if (desc.llr_scale == 0) bad = 1;
      if (desc.llr_clip < 1 || desc.llr_clip > 127) bad = 1;
      if (desc.base_budget < desc.layers) bad = 1;
    end
    return bad;
  endfunction

  // ---------------------------------------------------------------------------
  // Completion record
  // ---------------------------------------------------------------------------

  // Direction and prior as read, posterior only beside prior, zero unread
  function automatic int unsigned record_flags(desc_t desc, bit read_error);
    int unsigned flags;
    if (read_error) return 0;
    flags = desc.flags & (FlagDownlink | FlagPrior);
    if ((desc.flags & FlagPrior) != 0) flags |= desc.flags & FlagPosterior;
    return flags;
  endfunction

  typedef struct {
    int unsigned seq;
    int unsigned tag;
    int unsigned code;
    int unsigned flags;
    int unsigned fault;
    int unsigned emitted;
    int unsigned nodes;
    int unsigned saturated;
    longint unsigned reserved;
  } record_t;

  function automatic record_t unpack_record(logic [255:0] image);
    record_t record;
    record.seq = image[0+:32];
    record.tag = image[32+:16];
    record.code = image[48+:8];
    record.flags = image[56+:8];
    record.fault = image[64+:32];
    record.emitted = image[96+:32];
    record.nodes = image[128+:32];
    record.saturated = image[160+:32];
    record.reserved = image[192+:64];
    return record;
  endfunction

  // Completion codes
  localparam int unsigned CodeOk = 0;
  localparam int unsigned CodeMalformed = 1;
  localparam int unsigned CodeDescReadError = 2;
  localparam int unsigned CodeChanReadError = 3;
  localparam int unsigned CodePivot = 4;
  localparam int unsigned CodeStreamTag = 5;
  localparam int unsigned CodeStreamShort = 6;
  localparam int unsigned CodeStreamLong = 7;
  localparam int unsigned CodeAborted = 8;
  localparam int unsigned CodePriorTag = 9;
  localparam int unsigned CodePriorShort = 10;
  localparam int unsigned CodePriorLong = 11;
  localparam int unsigned NumCodes = 12;

  // Register offsets
  localparam int unsigned Id = 'h000;
  localparam int unsigned Version = 'h004;
  localparam int unsigned Ctrl = 'h008;
  localparam int unsigned Status = 'h00C;
  localparam int unsigned Abort = 'h010;
  localparam int unsigned ActiveSeq = 'h014;
  localparam int unsigned IrqStatus = 'h020;
  localparam int unsigned IrqEnable = 'h024;
  localparam int unsigned DescBaseLo = 'h040;
  localparam int unsigned DescBaseHi = 'h044;
  localparam int unsigned DescSize = 'h048;
  localparam int unsigned DescHead = 'h04C;
  localparam int unsigned DescTail = 'h050;
  localparam int unsigned CplBaseLo = 'h060;
  localparam int unsigned CplBaseHi = 'h064;
  localparam int unsigned CplSize = 'h068;
  localparam int unsigned CplHead = 'h06C;
  localparam int unsigned CplTail = 'h070;
  localparam int unsigned JobsDone = 'h080;
  localparam int unsigned JobsFailed = 'h084;
  localparam int unsigned VectorsOut = 'h088;
  localparam int unsigned Nodes = 'h08C;
  localparam int unsigned Saturated = 'h090;

  localparam int unsigned IrqDone = 1;
  localparam int unsigned IrqFailed = 2;
  localparam int unsigned IrqCplWrErr = 4;

endpackage

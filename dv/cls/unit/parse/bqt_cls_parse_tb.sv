// ============================================================================
// bqt_cls_parse_tb.sv
// Classifier parser unit testbench against the model
// ============================================================================

module bqt_cls_parse_tb #(
    parameter int unsigned HEADERS = 20000,
    parameter bit          LIBRARY = 1'b0
);
  import bqt_pkg::PORT_W;
  import bqt_pkg::TS_W;
  import bqt_cls_pkg::*;

  // ==========================================================================
  // Model and settings
  // ==========================================================================

  import "DPI-C" function void bqt_cls_model_parse(
    input bit [HDR_W-1:0] header,
    input int unsigned length,
    output int unsigned outer_tag,
    output int unsigned pcp,
    output int unsigned dei,
    output int unsigned outer_vid,
    output int unsigned inner_tag,
    output int unsigned inner_vid,
    output int unsigned ipv4,
    output int unsigned ipv6,
    output int unsigned dscp,
    output int unsigned mpls,
    output int unsigned tc,
    output int unsigned ptp,
    output int unsigned ptp_type
  );

  localparam int unsigned LEN_MAX = (1 << LEN_W) - 1;
  localparam string LIBRARY_PATH = "dv/tests/cases/cls_frames.hex";
  localparam int unsigned LIBRARY_CUT = HDR_BYTES + 2;
  localparam int unsigned WATCHDOG = 2_000_000;

  // Reset in the middle of the random headers, after this many of them
  localparam int unsigned RESET_AT = 3000;

  typedef struct {
    bqt_cls_fields_t fields;
    bqt_cls_frame_t  frame;
    int unsigned     due;
    string           name;
  } expected_t;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  bqt_cls_hdr_t    hdr;
  bqt_cls_parsed_t parsed;

  always #1389 clk = ~clk;

  bqt_cls_parse #(
      .CFG     (BQT_CLS_CFG_SMALL),
      .hdr_t   (bqt_cls_hdr_t),
      .parsed_t(bqt_cls_parsed_t)
  ) u_parse (
      .clk   (clk),
      .rst_n (rst_n),
      .hdr   (hdr),
      .parsed(parsed)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned lost_in_reset = 0;
  expected_t   pending           [$];

  // Header in flight, named for the reports
  string       offered_name;

  // Coverage of the flags, set and cut off
  int unsigned seen_set          [string];
  int unsigned seen_cut          [string];

  task automatic fail(string text);
    errors++;
    if (errors <= 30) $error("bqt_cls_parse_tb cycle %0d: %s", cycle, text);
  endtask

  // ==========================================================================
  // Expected fields from the model
  // ==========================================================================

  function automatic bqt_cls_fields_t model_fields(logic [HDR_W-1:0] header, int unsigned length);
    bqt_cls_fields_t fields;
    int unsigned outer_tag, pcp, dei, outer_vid, inner_tag, inner_vid;
    int unsigned ipv4, ipv6, dscp, mpls, tc, ptp, ptp_type;
    bqt_cls_model_parse(header, length, outer_tag, pcp, dei, outer_vid, inner_tag, inner_vid, ipv4,
                        ipv6, dscp, mpls, tc, ptp, ptp_type);
    fields.outer_tag = outer_tag[0];
    fields.outer_pcp = pcp[2:0];
    fields.outer_dei = dei[0];
    fields.outer_vid = outer_vid[VID_W-1:0];
    fields.inner_tag = inner_tag[0];
    fields.inner_vid = inner_vid[VID_W-1:0];
    fields.ipv4      = ipv4[0];
    fields.ipv6      = ipv6[0];
    fields.dscp      = dscp[DSCP_W-1:0];
    fields.mpls      = mpls[0];
    fields.mpls_tc   = tc[2:0];
    fields.ptp       = ptp[0];
    fields.ptp_type  = ptp_type[PTP_TYPE_W-1:0];
    return fields;
  endfunction

  // Flags always, and each field under its own flag
  function automatic string field_mismatch(bqt_cls_fields_t seen, bqt_cls_fields_t want);
    string text = "";
    if (seen.outer_tag != want.outer_tag) text = {text, " outer_tag"};
    if (seen.inner_tag != want.inner_tag) text = {text, " inner_tag"};
    if (seen.ipv4 != want.ipv4) text = {text, " ipv4"};
    if (seen.ipv6 != want.ipv6) text = {text, " ipv6"};
    if (seen.mpls != want.mpls) text = {text, " mpls"};
    if (seen.ptp != want.ptp) text = {text, " ptp"};
    if (want.outer_tag && seen.outer_pcp != want.outer_pcp) text = {text, " outer_pcp"};
    if (want.outer_tag && seen.outer_dei != want.outer_dei) text = {text, " outer_dei"};
    if (want.outer_tag && seen.outer_vid != want.outer_vid) text = {text, " outer_vid"};
    if (want.inner_tag && seen.inner_vid != want.inner_vid) text = {text, " inner_vid"};
    if ((want.ipv4 || want.ipv6) && seen.dscp != want.dscp) text = {text, " dscp"};
    if (want.mpls && seen.mpls_tc != want.mpls_tc) text = {text, " mpls_tc"};
    if (want.ptp && seen.ptp_type != want.ptp_type) text = {text, " ptp_type"};
    return text;
  endfunction

  localparam int unsigned FLAG_KINDS = 9;
  localparam string FLAG_NAMES[FLAG_KINDS] = '{
      "outer_tag",
      "inner_tag",
      "ipv4",
      "ipv6",
      "mpls",
      "ptp",
      "ptp_udp4",
      "ptp_udp6",
      "ptp_eth"
  };

  // Flags in the order of FLAG_NAMES, PTP split by its carrier
  function automatic bit [FLAG_KINDS-1:0] flags_of(bqt_cls_fields_t fields);
    return {
      fields.ptp && !fields.ipv4 && !fields.ipv6,
      fields.ptp && fields.ipv6,
      fields.ptp && fields.ipv4,
      fields.ptp,
      fields.mpls,
      fields.ipv6,
      fields.ipv4,
      fields.inner_tag,
      fields.outer_tag
    };
  endfunction

  function automatic void count_flags(bqt_cls_fields_t cut, bqt_cls_fields_t whole);
    bit [FLAG_KINDS-1:0] cut_set = flags_of(cut);
    bit [FLAG_KINDS-1:0] whole_set = flags_of(whole);
    for (int flag = 0; flag < FLAG_KINDS; flag++) begin
      if (cut_set[flag]) seen_set[FLAG_NAMES[flag]]++;
      if (whole_set[flag] && !cut_set[flag]) seen_cut[FLAG_NAMES[flag]]++;
    end
  endfunction

  // ==========================================================================
  // Checker, sampling the cycle that ends at each edge
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_in_reset += pending.size();
      pending.delete();
      if (parsed.valid === 1'b1) fail("parsed valid during reset");
    end else begin
      if (parsed.valid !== 1'b0 && parsed.valid !== 1'b1) fail("parsed valid unknown");
      if (parsed.valid === 1'b1) begin
        if (pending.size() == 0) begin
          fail("parsed valid with no header in flight");
        end else begin
          automatic expected_t want = pending.pop_front();
          automatic string     wrong;
          if (want.due != cycle) begin
            fail($sformatf(
                 "%s: parsed %0d cycles after its header, expected %0d",
                 want.name,
                 cycle + PARSE_LATENCY - want.due,
                 PARSE_LATENCY
                 ));
          end
          wrong = field_mismatch(parsed.fields, want.fields);
          if (wrong != "") begin
            fail($sformatf(
                 "%s length %0d: fields%s differ, seen %p expected %p",
                 want.name,
                 want.frame.length,
                 wrong,
                 parsed.fields,
                 want.fields
                 ));
          end
          if (parsed.frame !== want.frame) begin
            fail($sformatf("%s: frame record %p, expected %p", want.name, parsed.frame, want.frame
                 ));
          end
          checked++;
        end
      end
      if (pending.size() != 0 && pending[0].due < cycle) begin
        fail($sformatf(
             "%s: no parsed output %0d cycles after its header", pending[0].name, PARSE_LATENCY));
        void'(pending.pop_front());
      end
      if (hdr.valid) begin
        automatic expected_t want;
        want.frame  = hdr.frame;
        want.fields = model_fields(hdr.hdr, hdr.frame.length);
        want.due    = cycle + PARSE_LATENCY;
        want.name   = offered_name;
        pending.push_back(want);
      end
    end
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "bqt_cls_parse_tb: watchdog at cycle %0d", cycle);
  end

  // ==========================================================================
  // Drive
  // ==========================================================================

  function automatic bqt_cls_frame_t random_frame(int unsigned length);
    bqt_cls_frame_t frame;
    int unsigned    kept;
    frame.port       = PORT_W'($urandom);
    frame.timestamp  = TS_W'({$urandom, $urandom, $urandom});
    frame.length     = LEN_W'(length > LEN_MAX ? LEN_MAX : length);
    kept             = length > 9216 ? 9216 : (length == 0 ? 1 : length);
    frame.beats      = BEATS_W'((kept + 63) / 64);
    frame.last_bytes = LAST_BYTES_W'(kept - 64 * ((kept + 63) / 64 - 1));
    frame.time_stamp = TIME_W'($urandom);
    frame.mac_error  = ($urandom_range(9) == 0);
    frame.too_long   = length > 9216;
    frame.keep_error = ($urandom_range(9) == 0);
    frame.runt       = length < 14;
    return frame;
  endfunction

  // Junk on the idle cycles, which the unit must ignore
  task automatic idle();
    hdr.valid <= 1'b0;
    hdr.hdr   <= {32{$urandom}};
    hdr.frame <= random_frame($urandom_range(1, 300));
  endtask

  // One header in a slot, then idle for the rest of a random gap
  task automatic offer(logic [HDR_W-1:0] header, int unsigned length, string name);
    logic [HDR_W-1:0] cut = header;
    for (int unsigned at = length; at < HDR_BYTES; at++) cut[8*at+:8] = 8'h00;
    hdr.valid    <= 1'b1;
    hdr.hdr      <= cut;
    hdr.frame    <= random_frame(length);
    offered_name <= name;
    @(posedge clk);
    idle();
    repeat ($urandom_range(3) == 0 ? $urandom_range(1, 6) : 1) @(posedge clk);
  endtask

  // ==========================================================================
  // Random headers
  // ==========================================================================

  logic [7:0] bytes[HDR_BYTES];

  function automatic void put16(int unsigned at, int unsigned value);
    if (at + 1 < HDR_BYTES) begin
      bytes[at]   = value[15:8];
      bytes[at+1] = value[7:0];
    end
  endfunction

  function automatic int unsigned pick_tpid();
    int unsigned tpids[3] = '{'h8100, 'h88A8, 'h9100};
    int unsigned near [5] = '{'h8101, 'h88A9, 'h9101, 'h8000, 'h0081};
    return $urandom_range(9) == 0 ? near[$urandom_range(4)] : tpids[$urandom_range(2)];
  endfunction

  function automatic int unsigned pick_udp_port();
    int unsigned choice;
    int unsigned near[4] = '{318, 321, 'h3F01, 'h4001};
    choice = $urandom_range(9);
    case (choice)
      0, 1, 2, 3: return 319;
      4, 5, 6:    return 320;
      7, 8:       return near[$urandom_range(3)];
      default:    return $urandom_range(16'hFFFF);
    endcase
  endfunction

  // UDP header at at, PTP byte after it; returns the end of the PTP byte
  function automatic int unsigned put_udp(int unsigned at);
    put16(at + 2, pick_udp_port());
    return at + 9;
  endfunction

  function automatic int unsigned put_ipv4(int unsigned at);
    int unsigned choice;
    int unsigned ihl = $urandom_range(3) == 0 ? $urandom_range(15) : $urandom_range(5, 15);
    int unsigned version = $urandom_range(9) == 0 ? $urandom_range(15) : 4;
    bytes[at] = 8'(version << 4 | ihl);
    bytes[at+6] = 8'h00;
    bytes[at+7] = 8'h00;
    choice = $urandom_range(9);
    case (choice)
      0:       bytes[at+6] = 8'h20 | 8'($urandom_range(31));  // MF
      1:       bytes[at+6] = 8'($urandom_range(1, 31));  // offset high bits
      2:       bytes[at+7] = 8'($urandom_range(1, 255));  // offset low bits
      3:       bytes[at+6] = 8'h40;  // DF alone
      4:       bytes[at+6] = 8'h80;  // reserved bit
      default: ;
    endcase
    if (at + 9 < HDR_BYTES) bytes[at+9] = $urandom_range(4) == 0 ? 8'($urandom) : 8'd17;
    return put_udp(at + 4 * (ihl < 5 ? 5 : ihl));
  endfunction

  function automatic int unsigned put_ipv6(int unsigned at);
    int unsigned version = $urandom_range(9) == 0 ? $urandom_range(15) : 6;
    bytes[at] = 8'(version << 4 | $urandom_range(15));
    if (at + 6 < HDR_BYTES) bytes[at+6] = $urandom_range(4) == 0 ? 8'($urandom) : 8'd17;
    return put_udp(at + 40);
  endfunction

  // Fills bytes with a header and returns the offset just past its last
  // field, so that lengths around it cut fields off
  function automatic int unsigned build_header();
    int unsigned choice;
    int unsigned at = 12;
    int unsigned tags;
    int unsigned ethertype;
    int unsigned types[8] = '{'h0800, 'h86DD, 'h8847, 'h8848, 'h88F7, 'h0806, 'h8100, 'h88A8};
    foreach (bytes[i]) bytes[i] = 8'($urandom);
    choice = $urandom_range(9);
    case (choice)
      0, 1:       tags = 0;
      2, 3, 4:    tags = 1;
      5, 6, 7, 8: tags = 2;
      default:    tags = 3;
    endcase
    repeat (tags) begin
      put16(at, pick_tpid());
      at += 4;
    end
    ethertype = $urandom_range(6) == 0 ? types[$urandom_range(7)] : types[$urandom_range(4)];
    if ($urandom_range(19) == 0) ethertype = $urandom_range(16'hFFFF);
    put16(at, ethertype);
    at += 2;
    case (ethertype)
      'h0800:         return put_ipv4(at);
      'h86DD:         return put_ipv6(at);
      'h8847, 'h8848: return at + 4;
      'h88F7:         return at + 1;
      default:        return at + 2;
    endcase
  endfunction

  function automatic logic [HDR_W-1:0] packed_header();
    logic [HDR_W-1:0] header;
    foreach (bytes[i]) header[8*i+:8] = bytes[i];
    return header;
  endfunction

  task automatic random_headers(int unsigned count);
    int unsigned choice;
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned             span = build_header();
      int unsigned             length;
      logic        [HDR_W-1:0] header = packed_header();
      choice = $urandom_range(9);
      case (choice)
        0, 1, 2, 3, 4: length = $urandom_range(1, span + 2);
        5, 6, 7:       length = $urandom_range(1, 200);
        8:             length = $urandom_range(129, 1518);
        default:       length = $urandom_range(1519, 20000);
      endcase
      count_flags(model_fields(header, length), model_fields(header, HDR_BYTES));
      if (n == RESET_AT) reset_midway(header, length);
      else offer(header, length, $sformatf("random header %0d", n));
    end
  endtask

  // Reset with a header in flight: it is lost, and the unit restarts
  task automatic reset_midway(logic [HDR_W-1:0] header, int unsigned length);
    hdr.valid    <= 1'b1;
    hdr.hdr      <= header;
    hdr.frame    <= random_frame(length);
    offered_name <= "header cut by a reset";
    @(posedge clk);
    idle();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // ==========================================================================
  // Frame library, whole and cut at every length up to the header's end
  // ==========================================================================

  task automatic library_headers(string path, output int unsigned frames);
    int    file;
    string line;
    frames = 0;
    file   = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("frame library %s cannot be opened", path));
      return;
    end
    while ($fgets(
        line, file
    ) != 0) begin
      string                   name;
      int unsigned             length;
      int unsigned             field = 0;
      int                      start = 0;
      logic        [HDR_W-1:0] header = '0;
      if (line.len() == 0 || line[0] == "#") continue;
      for (int at = 0; at <= line.len() && field < 4; at++) begin
        if (at == line.len() || line[at] == " " || line[at] == "\n") begin
          string token = line.substr(start, at - 1);
          if (at > start) begin
            case (field)
              0: name = token;
              1: length = token.atoi();
              2: void'($sscanf(token, "%h", header[0+:512]));
              3: void'($sscanf(token, "%h", header[512+:512]));
              default: ;
            endcase
            field++;
          end
          start = at + 1;
        end
      end
      if (field < 3) begin
        fail($sformatf("frame library line not understood: %s", line));
        continue;
      end
      frames++;
      count_flags(model_fields(header, length), model_fields(header, length));
      offer(header, length, {name, " whole"});
      for (int unsigned cut = 1; cut <= LIBRARY_CUT && cut < length; cut++) begin
        count_flags(model_fields(header, cut), model_fields(header, length));
        offer(header, cut, $sformatf("%s cut to %0d", name, cut));
      end
    end
    $fclose(file);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int unsigned frames;

    idle();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    random_headers(HEADERS);
    if (LIBRARY) begin
      library_headers(LIBRARY_PATH, frames);
      if (frames == 0) fail("frame library holds no frame");
      $display("bqt_cls_parse_tb: %0d library frames, whole and cut", frames);
    end

    repeat (PARSE_LATENCY + 4) @(posedge clk);
    if (pending.size() != 0) fail($sformatf("%0d headers never parsed", pending.size()));
    foreach (seen_set[name]) begin
      $display("bqt_cls_parse_tb: %s set %0d times, cut off %0d times", name, seen_set[name],
               seen_cut.exists(name) ? seen_cut[name] : 0);
      if (!seen_cut.exists(name) || seen_cut[name] == 0) fail({name, " never cut off"});
    end
    if (seen_set.num() != FLAG_KINDS) fail("a flag was never set");
    $display("bqt_cls_parse_tb: %0d headers checked, %0d lost in the reset", checked,
             lost_in_reset);
    $display("bqt_cls_parse_tb: %0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "bqt_cls_parse_tb: %0d errors", errors);
    $finish;
  end

endmodule

// ============================================================================
// bqt_cls_parse.sv
// Header parser for tags, IP, MPLS and PTP
// ============================================================================

module bqt_cls_parse
  import bqt_pkg::PRIO_W;
  import bqt_cls_pkg::*;
#(
    // Every unit takes the configuration, and the parser's work is the same
    // at every size.
    /* verilator lint_off UNUSEDPARAM */
    parameter bqt_cls_cfg_t CFG      = BQT_CLS_CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
    parameter type          hdr_t    = bqt_cls_hdr_t,
    parameter type          parsed_t = bqt_cls_parsed_t
) (
    input logic clk,
    input logic rst_n,

    // Header of a frame
    input hdr_t hdr,

    // Fields, PARSE_LATENCY cycles later
    output parsed_t parsed
);

  // ==========================================================================
  // Header layout
  // ==========================================================================

  localparam int unsigned TYPE_AT = 12;
  localparam int unsigned TAG_BYTES = 4;
  localparam int unsigned L3_AT = TYPE_AT + 2;
  localparam int unsigned AVAIL_W = 7;
  localparam int unsigned AVAIL_MAX = 2 ** AVAIL_W - 1;

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [15:0] TPID_QINQ = 16'h9100;
  localparam logic [15:0] TYPE_IPV4 = 16'h0800;
  localparam logic [15:0] TYPE_IPV6 = 16'h86DD;
  localparam logic [15:0] TYPE_MPLS_UC = 16'h8847;
  localparam logic [15:0] TYPE_MPLS_MC = 16'h8848;
  localparam logic [15:0] TYPE_PTP = 16'h88F7;

  // Bytes of the L3 header, counted from its start
  localparam int unsigned IP_VERSION_AT = 0;
  localparam int unsigned IP_CLASS_AT = 1;
  localparam int unsigned MPLS_TC_AT = 2;
  localparam int unsigned IPV4_FRAG_AT = 6;
  localparam int unsigned IPV4_PROTO_AT = 9;
  localparam int unsigned IPV6_NEXT_AT = 6;
  localparam int unsigned IPV6_HEADER = 40;
  localparam int unsigned IPV4_MIN_IHL = 5;
  localparam logic [7:0] PROTO_UDP = 8'd17;

  // The UDP header starts at 34 + 4k bytes, k = tags + IHL - 5 for IPv4
  // (0 to 12) and tags + 5 for IPv6.
  localparam int unsigned UDP_FIRST = L3_AT + 4 * IPV4_MIN_IHL;
  localparam int unsigned UDP_STEP = 4;
  localparam int unsigned UDP_PLACES = 13;
  localparam int unsigned UDP_PLACE_W = 4;
  localparam int unsigned UDP_PORT_AT = 2;
  localparam int unsigned UDP_HEADER = 8;
  localparam logic [15:0] PTP_EVENT_PORT = 16'd319;
  localparam logic [15:0] PTP_GENERAL_PORT = 16'd320;

  function automatic logic is_tpid(logic [15:0] value);
    return value == TPID_CTAG || value == TPID_STAG || value == TPID_QINQ;
  endfunction

  // Bytes past the last one read (the first PTP byte after the deepest UDP
  // header) are never looked at.
  localparam int unsigned LAST_READ = UDP_FIRST + UDP_STEP * (UDP_PLACES - 1) + UDP_HEADER;

  logic [LAST_READ:0][7:0] header;
  logic                    unused_tail;

  assign header      = hdr.hdr[8*(LAST_READ+1)-1:0];
  assign unused_tail = ^hdr.hdr[HDR_W-1:8*(LAST_READ+1)];

  function automatic logic [15:0] header_word(int unsigned index);
    return {header[index], header[index+1]};
  endfunction

  // Byte at an offset from the end of the tags, L3 bytes and EtherType alike
  function automatic logic [7:0] after_tags(logic [1:0] tags, int unsigned index);
    case (tags)
      2'd0:    return header[index];
      2'd1:    return header[index+TAG_BYTES];
      default: return header[index+2*TAG_BYTES];
    endcase
  endfunction

  // ==========================================================================
  // Stage A: tags, EtherType and L3 bytes
  // ==========================================================================

  typedef struct packed {
    logic [7:0] version;
    logic [7:0] traffic_class;
    logic [7:0] label_tc;
    logic [7:0] frag_high;
    logic [7:0] frag_low;
    logic [7:0] protocol;
  } l3_bytes_t;

  // Destination port and first PTP byte for one UDP header start
  typedef struct packed {
    logic [15:0] port;
    logic [7:0]  ptp_first;
  } udp_bytes_t;

  typedef struct packed {
    logic                        outer_tag;
    logic                        inner_tag;
    logic [1:0]                  tags;
    logic [15:0]                 outer_tci;
    logic [15:0]                 inner_tci;
    logic                        type_present;
    logic [15:0]                 ethertype;
    logic [AVAIL_W-1:0]          l3_avail;
    l3_bytes_t                   l3;
    udp_bytes_t [UDP_PLACES-1:0] udp;
    bqt_cls_frame_t              frame;
  } stage_a_t;

  logic     a_valid;
  stage_a_t a_next;
  stage_a_t a_q;

  always_comb begin
    logic [LEN_W-1:0] length;
    logic [     15:0] outer_type;
    logic [     15:0] inner_type;
    logic [  LEN_W:0] l3_left;
    logic [      1:0] tags;

    length = hdr.frame.length;
    outer_type = header_word(TYPE_AT);
    inner_type = header_word(TYPE_AT + TAG_BYTES);

    a_next = '0;
    a_next.frame = hdr.frame;
    a_next.outer_tci = header_word(TYPE_AT + 2);
    a_next.inner_tci = header_word(TYPE_AT + TAG_BYTES + 2);

    // A tag counts only when its four bytes are in the frame
    a_next.outer_tag = is_tpid(outer_type) && length >= LEN_W'(TYPE_AT + TAG_BYTES);
    a_next.inner_tag = a_next.outer_tag && is_tpid(inner_type) &&
        length >= LEN_W'(TYPE_AT + 2 * TAG_BYTES);
    tags = {1'b0, a_next.outer_tag} + {1'b0, a_next.inner_tag};
    a_next.tags = tags;

    // Tag count mux
    a_next.ethertype = {after_tags(tags, TYPE_AT), after_tags(tags, TYPE_AT + 1)};
    a_next.l3.version = after_tags(tags, L3_AT + IP_VERSION_AT);
    a_next.l3.traffic_class = after_tags(tags, L3_AT + IP_CLASS_AT);
    a_next.l3.label_tc = after_tags(tags, L3_AT + MPLS_TC_AT);
    a_next.l3.frag_high = after_tags(tags, L3_AT + IPV4_FRAG_AT);
    a_next.l3.frag_low = after_tags(tags, L3_AT + IPV4_FRAG_AT + 1);
    a_next.l3.protocol = after_tags(tags, L3_AT + IPV4_PROTO_AT);

    // Bytes present from the L3 start, clamped above every offset read
    l3_left = {1'b0, length} - (LEN_W + 1)'(L3_AT) - (LEN_W + 1)'({tags, 2'b00});
    a_next.type_present = !l3_left[LEN_W];
    if (l3_left[LEN_W]) begin
      a_next.l3_avail = '0;
    end else if (l3_left > (LEN_W + 1)'(AVAIL_MAX)) begin
      a_next.l3_avail = AVAIL_W'(AVAIL_MAX);
    end else begin
      a_next.l3_avail = l3_left[AVAIL_W-1:0];
    end

    // Fixed byte positions, chosen in stage B
    for (int k = 0; k < UDP_PLACES; k++) begin
      a_next.udp[k].port = header_word(UDP_FIRST + UDP_STEP * k + UDP_PORT_AT);
      a_next.udp[k].ptp_first = header[UDP_FIRST+UDP_STEP*k+UDP_HEADER];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= hdr.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr.valid) begin
      a_q <= a_next;
    end
  end

  // ==========================================================================
  // Stage B: L3 headers and UDP place
  // ==========================================================================

  typedef struct packed {
    logic                  outer_tag;
    logic                  inner_tag;
    logic [15:0]           outer_tci;
    logic [15:0]           inner_tci;
    logic                  ipv4;
    logic                  ipv6;
    logic [DSCP_W-1:0]     dscp;
    logic                  mpls;
    logic [PRIO_W-1:0]     mpls_tc;
    logic                  ether_ptp;
    logic                  udp;
    logic [15:0]           udp_port;
    logic [PTP_TYPE_W-1:0] ptp_type;
    bqt_cls_frame_t        frame;
  } stage_b_t;

  logic     b_valid;
  stage_b_t b_next;
  stage_b_t b_q;

  always_comb begin
    logic       [            3:0] version;
    logic       [            3:0] ihl;
    logic                         ipv4_type;
    logic                         ipv6_type;
    logic                         ipv4_udp;
    logic                         ipv6_udp;
    logic       [    AVAIL_W-1:0] udp_at;
    logic       [UDP_PLACE_W-1:0] place;
    udp_bytes_t                   udp_bytes;

    version = a_q.l3.version[7:4];
    ihl = a_q.l3.version[3:0];
    ipv4_type = a_q.type_present && a_q.ethertype == TYPE_IPV4;
    ipv6_type = a_q.type_present && a_q.ethertype == TYPE_IPV6;

    b_next = '0;
    b_next.frame = a_q.frame;
    b_next.outer_tag = a_q.outer_tag;
    b_next.inner_tag = a_q.inner_tag;
    b_next.outer_tci = a_q.outer_tag ? a_q.outer_tci : '0;
    b_next.inner_tci = a_q.inner_tag ? a_q.inner_tci : '0;

    // IP version and class need the first two L3 bytes
    b_next.ipv4 = ipv4_type && a_q.l3_avail >= AVAIL_W'(IP_CLASS_AT + 1) && version == 4'd4
        && ihl >= 4'(IPV4_MIN_IHL);
    b_next.ipv6 = ipv6_type && a_q.l3_avail >= AVAIL_W'(IP_CLASS_AT + 1) && version == 4'd6;
    if (b_next.ipv4) begin
      b_next.dscp = a_q.l3.traffic_class[7:2];
    end else if (b_next.ipv6) begin
      b_next.dscp = {a_q.l3.version[3:0], a_q.l3.traffic_class[7:6]};
    end

    b_next.mpls = a_q.type_present && (a_q.ethertype == TYPE_MPLS_UC
        || a_q.ethertype == TYPE_MPLS_MC) && a_q.l3_avail >= AVAIL_W'(4);
    b_next.mpls_tc = b_next.mpls ? a_q.l3.label_tc[3:1] : '0;

    b_next.ether_ptp = a_q.type_present && a_q.ethertype == TYPE_PTP && a_q.l3_avail >= AVAIL_W'(1);

    // UDP of an unfragmented IPv4 packet, or as IPv6's first next header
    ipv4_udp = b_next.ipv4 && a_q.l3_avail >= AVAIL_W'(IPV4_PROTO_AT + 1)
        && a_q.l3.protocol == PROTO_UDP && !a_q.l3.frag_high[5]
        && a_q.l3.frag_high[4:0] == '0 && a_q.l3.frag_low == '0;
    ipv6_udp = b_next.ipv6 && a_q.l3_avail >= AVAIL_W'(IPV6_NEXT_AT + 1)
        && a_q.l3.frag_high == PROTO_UDP;

    place = '0;
    udp_at = AVAIL_W'(IPV6_HEADER);
    if (ipv4_udp) begin
      place  = UDP_PLACE_W'(a_q.tags) + (ihl - 4'(IPV4_MIN_IHL));
      udp_at = {1'b0, ihl, 2'b00};
    end else if (ipv6_udp) begin
      place = UDP_PLACE_W'(a_q.tags) + UDP_PLACE_W'((IPV6_HEADER - 4 * IPV4_MIN_IHL) / UDP_STEP);
    end

    udp_bytes = (int'(place) < UDP_PLACES) ? a_q.udp[place] : '0;
    b_next.udp = (ipv4_udp || ipv6_udp) && a_q.l3_avail >= udp_at + AVAIL_W'(UDP_HEADER + 1);
    b_next.udp_port = udp_bytes.port;

    // PTP message type, over Ethernet or from the UDP payload
    b_next.ptp_type = b_next.ether_ptp ? a_q.l3.version[3:0] : udp_bytes.ptp_first[3:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_q <= b_next;
    end
  end

  // ==========================================================================
  // Stage C: PTP and output register
  // ==========================================================================

  bqt_cls_fields_t c_fields;
  logic            c_valid;
  bqt_cls_fields_t c_fields_q;
  bqt_cls_frame_t  c_frame_q;

  always_comb begin
    logic udp_ptp;

    udp_ptp = b_q.udp && (b_q.udp_port == PTP_EVENT_PORT || b_q.udp_port == PTP_GENERAL_PORT);

    c_fields = '0;
    c_fields.outer_tag = b_q.outer_tag;
    c_fields.outer_pcp = b_q.outer_tci[15:13];
    c_fields.outer_dei = b_q.outer_tci[12];
    c_fields.outer_vid = b_q.outer_tci[VID_W-1:0];
    c_fields.inner_tag = b_q.inner_tag;
    c_fields.inner_vid = b_q.inner_tci[VID_W-1:0];
    c_fields.ipv4 = b_q.ipv4;
    c_fields.ipv6 = b_q.ipv6;
    c_fields.dscp = b_q.dscp;
    c_fields.mpls = b_q.mpls;
    c_fields.mpls_tc = b_q.mpls_tc;
    c_fields.ptp = b_q.ether_ptp || udp_ptp;
    c_fields.ptp_type = c_fields.ptp ? b_q.ptp_type : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      c_fields_q <= c_fields;
      c_frame_q  <= b_q.frame;
    end
  end

  always_comb begin
    parsed        = '0;
    parsed.valid  = c_valid;
    parsed.fields = c_fields_q;
    parsed.frame  = c_frame_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_cls_parse_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) hdr.valid |=> !hdr.valid)
  else $error("bqt_cls_parse: headers in consecutive cycles");

  bqt_cls_parse_latency :
  assert property (@(posedge clk) disable iff (!rst_n) hdr.valid |-> ##PARSE_LATENCY parsed.valid)
  else $error("bqt_cls_parse: fields not out %0d cycles after the header", PARSE_LATENCY);

  bqt_cls_parse_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) parsed.valid |-> $past(
      hdr.valid, PARSE_LATENCY
  ))
  else $error("bqt_cls_parse: fields out without a header");

  bqt_cls_parse_frame_kept :
  assert property (@(posedge clk) disable iff (!rst_n) parsed.valid |-> parsed.frame == $past(
      hdr.frame, PARSE_LATENCY
  ))
  else $error("bqt_cls_parse: frame record changed on the way");
`endif

endmodule

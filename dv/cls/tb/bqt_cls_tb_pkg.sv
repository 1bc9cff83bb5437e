// ============================================================================
// bqt_cls_tb_pkg.sv
// Classifier testbench types, frames and model imports
// ============================================================================

package bqt_cls_tb_pkg;

  import bqt_pkg::PORT_W;
  import bqt_cls_pkg::*;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  import "DPI-C" function int bqt_cls_model_configure(
      input int unsigned ports, input int unsigned services, input int unsigned sets,
      input int unsigned profiles, input int unsigned maps, input int unsigned buffer_beats,
      input int unsigned records, input int unsigned max_frame);
  import "DPI-C" function void bqt_cls_model_write(input int unsigned addr, input int unsigned data);
  import "DPI-C" function int bqt_cls_model_read(input int unsigned addr, output int unsigned data);
  import "DPI-C" function void bqt_cls_model_byte(input byte unsigned value);
  import "DPI-C" function int bqt_cls_model_frame(input int unsigned port, input int unsigned time_stamp,
                                                  input int unsigned keep_error,
                                                  input int unsigned mac_error,
                                                  output int unsigned qid, output int unsigned prio,
                                                  output int unsigned color);
  import "DPI-C" function void bqt_cls_model_levels(input int unsigned level, input int unsigned index,
                                                    output longint unsigned committed,
                                                    output longint unsigned peak);
  import "DPI-C" function int bqt_cls_model_save();
  import "DPI-C" function void bqt_cls_model_restore(input int unsigned handle);

  // ==========================================================================
  // Register addresses
  // ==========================================================================

  function automatic int reg_addr(logic [3:0] window, logic [15:0] offset);
    return (int'(window) << 16) | int'(offset);
  endfunction

  localparam int REG_ID       = reg_addr(CLS_WIN_GLOBAL, CLS_ID);
  localparam int REG_STATUS   = reg_addr(CLS_WIN_GLOBAL, CLS_STATUS);
  localparam int REG_SCRATCH  = reg_addr(CLS_WIN_GLOBAL, CLS_SCRATCH);
  localparam int PORT_WORDS   = 9;
  localparam int SVC_WORDS[9] = '{'h00, 'h04, 'h08, 'h10, 'h14, 'h18, 'h1C, 'h20, 'h24};

  function automatic int reg_port_count(int port, int word);
    return reg_addr(CLS_WIN_GLOBAL, CLS_PSTAT_BASE) + 64 * port + 4 * word;
  endfunction

  function automatic int reg_port_ctrl(int port);
    return reg_addr(CLS_WIN_LOOKUP, CLS_PORT_CTRL) + 4 * port;
  endfunction

  function automatic int reg_port_dscp(int port, int word);
    return reg_addr(CLS_WIN_LOOKUP, CLS_PORT_DSCP) + 32 * port + 4 * word;
  endfunction

  function automatic int reg_cos(int map, int index);
    return reg_addr(CLS_WIN_LOOKUP, CLS_COS_BASE) + 4 * (COS_ENTRIES * map + index);
  endfunction

  function automatic int reg_service(int service);
    return reg_addr(CLS_WIN_LOOKUP, CLS_SVC_BASE) + 4 * service;
  endfunction

  function automatic int reg_flow_service(int entry);
    return reg_addr(CLS_WIN_LOOKUP, CLS_FLOW_BASE) + 8 * entry;
  endfunction

  function automatic int reg_flow_key(int entry);
    return reg_addr(CLS_WIN_LOOKUP, CLS_FLOW_BASE) + 8 * entry + 4;
  endfunction

  function automatic int reg_profile(int profile, int word);
    return reg_addr(CLS_WIN_POLICE, CLS_PROF_BASE) + 16 * profile + 4 * word;
  endfunction

  function automatic int reg_spolicer(int service);
    return reg_addr(CLS_WIN_POLICE, CLS_SPOL_BASE) + 4 * service;
  endfunction

  function automatic int reg_cpolicer(int queue);
    return reg_addr(CLS_WIN_POLICE, CLS_CPOL_BASE) + 4 * queue;
  endfunction

  function automatic int reg_svc_count(int service, int offset);
    return reg_addr(CLS_WIN_SVCSTAT, 16'h0000) + 64 * service + offset;
  endfunction

  // Registers that take a write without pslverr when the core is ready. The
  // port counters clear on a write, the service counters on a write to a
  // frame count or to the low word of a byte count.
  function automatic bit reg_writable(bqt_cls_cfg_t cfg, int addr);
    int window    = (addr >> 16) & 'hF;
    int offset    = addr & 'hFFFF;
    int pstat     = int'(CLS_PSTAT_BASE);
    int dscp_base = int'(CLS_PORT_DSCP);
    int cos_base  = int'(CLS_COS_BASE);
    int svc_base  = int'(CLS_SVC_BASE);
    int flow_base = int'(CLS_FLOW_BASE);
    int spol_base = int'(CLS_SPOL_BASE);
    int cpol_base = int'(CLS_CPOL_BASE);
    if (addr[1:0] != 0) return 0;
    case (window)
      0: begin
        if (offset == int'(CLS_SCRATCH)) return 1;
        return offset >= pstat && offset < pstat + 64 * cfg.ports && (offset - pstat) % 64 < 4 * PORT_WORDS;
      end
      1: begin
        if (offset < dscp_base) return offset < 4 * cfg.ports;
        if (offset < cos_base) return offset < dscp_base + 32 * cfg.ports;
        if (offset < svc_base) return offset < cos_base + 4 * COS_ENTRIES * cfg.cos_maps;
        if (offset < flow_base) return offset < svc_base + 4 * cfg.services;
        return offset < flow_base + 8 * cfg_flow_entries(cfg);
      end
      2: begin
        if (offset < spol_base) return offset < 16 * cfg.profiles;
        if (offset < cpol_base) return offset < spol_base + 4 * cfg.services;
        return offset < cpol_base + 4 * cfg_policers(cfg);
      end
      3: begin
        if (offset >= 64 * cfg.services) return 0;
        return (offset % 64) inside {'h00, 'h04, 'h08, 'h10, 'h18, 'h20};
      end
      default: return 0;
    endcase
  endfunction

  // What the testbench knows of the core: in reset, released but not yet seen
  // ready, or ready
  typedef enum int {
    CORE_RESET,
    CORE_UNSURE,
    CORE_READY
  } bqt_cls_core_state_e;

  // Registers answered in the APB domain, whatever the core's state
  function automatic bit reg_apb_side(int addr);
    return addr == REG_ID || addr == REG_STATUS || addr == REG_SCRATCH;
  endfunction

  // ==========================================================================
  // Field encodings
  // ==========================================================================

  localparam int CORE_MHZ    = 360;
  localparam int CORE_PERIOD = 2778;

  // Wire bytes of a frame beyond its length, and the rate units of the
  // stream pacing: a rate in Mb/s is added each cycle, and a byte costs
  // BYTE_UNITS
  localparam int WIRE_GAP   = 20;
  localparam int BYTE_UNITS = 8 * CORE_MHZ;

  // Bytes per core cycle in units of 2^-26, rounded to nearest
  function automatic longint unsigned rate_of_mbps(real mbps);
    real value = mbps * 1.0e6 / 8.0 / (real'(CORE_MHZ) * 1.0e6) * real'(64'd1 << RATE_FRAC_W);
    return longint'(value + 0.5);
  endfunction

  function automatic int unsigned port_ctrl_word(int key_mode, bit miss_drop, bit pfc_dscp,
                                                 int default_prio, int default_service);
    return (key_mode & 3) | (int'(miss_drop) << 2) | (int'(pfc_dscp) << 3) |
           ((default_prio & 7) << 4) | ((default_service & 'h3FF) << 16);
  endfunction

  function automatic int unsigned service_word(bit enable, int trust, int cos_map, bit color_aware,
                                               bit red_drop, int default_class, int express_port = 0,
                                               int ptp_mask = 0);
    return int'(enable) | ((trust & 3) << 1) | ((cos_map & 'hF) << 3) | (int'(color_aware) << 7) |
           (int'(red_drop) << 8) | ((default_class & 7) << 9) | ((express_port & 'hF) << 12) |
           ((ptp_mask & 'hFFFF) << 16);
  endfunction

  function automatic bit [KEY_W-1:0] flow_key(int key_mode, int port, int outer_vid, int inner_vid);
    return {KEY_MODE_W'(key_mode), PORT_W'(port), VID_W'(outer_vid), VID_W'(inner_vid)};
  endfunction

  // Set of a key: CRC-10, polynomial 0x233, zero start, key bit 29 first
  function automatic int flow_set(bqt_cls_cfg_t cfg, bit [KEY_W-1:0] key);
    bit [9:0] crc = '0;
    for (int i = KEY_W - 1; i >= 0; i--) begin
      bit feedback = crc[9] ^ key[i];
      crc = {crc[8:0], 1'b0};
      if (feedback) crc ^= 10'h233;
    end
    return int'(crc) & ((1 << index_w(cfg.flow_sets)) - 1);
  endfunction

  // ==========================================================================
  // Frames
  // ==========================================================================

  localparam int KEEP_NONE       = 0;
  localparam int KEEP_PARTIAL    = 1;
  localparam int KEEP_EMPTY_LAST = 2;
  localparam int KEEP_GAP_LAST   = 3;

  class bqt_cls_frame;
    string        name;
    byte unsigned data[];
    int           port;
    bit           mac_error;
    int           keep_fault;
    int           gap_before;
    longint       start_cycle;
    int           pfc_prio = -1;
    int           id;

    // Set by the driver and the scoreboard
    bit [79:0]    timestamp;
    longint       handed_cycle = -1;
    longint       offer_cycle = -1;
    longint       last_cycle;
    int           seq;
    int           reason;
    int           qid;
    int           prio;
    int           color;

    function int length();
      return data.size();
    endfunction

    function int beats();
      int count = (data.size() + 63) / 64;
      if (count == 0) count = 1;
      return count + int'(keep_fault == KEEP_EMPTY_LAST);
    endfunction

    function bit [511:0] beat_data(int beat);
      bit [511:0] word = '0;
      for (int i = 0; i < 64 && 64 * beat + i < data.size(); i++) word[8*i+:8] = data[64*beat+i];
      return word;
    endfunction

    // A partial fault clears a byte of the first beat, a gap fault moves the
    // last byte of the last beat one place up
    function bit [63:0] beat_keep(int beat);
      int rest = data.size() - 64 * beat;
      bit [63:0] keep;
      if (beat == beats() - 1 && keep_fault == KEEP_EMPTY_LAST) return '0;
      keep = rest >= 64 ? '1 : (64'h1 << rest) - 1;
      if (keep_fault == KEEP_PARTIAL && beat == 0) keep[1 + id % 62] = 1'b0;
      if (keep_fault == KEEP_GAP_LAST && beat == beats() - 1) begin
        keep[rest-1] = 1'b0;
        keep[rest]   = 1'b1;
      end
      return keep;
    endfunction

    // Shapes the data so that the length the design counts from tkeep equals
    // the bytes given to the model
    function void set_keep_fault(int fault);
      int rest;
      keep_fault = fault;
      case (fault)
        KEEP_PARTIAL: if (data.size() <= 64) resize(65 + id % 60);
        KEEP_EMPTY_LAST: if (data.size() % 64 != 0) resize(64 * ((data.size() + 63) / 64));
        KEEP_GAP_LAST: begin
          rest = data.size() % 64;
          if (rest < 2) resize(data.size() + 2 - rest + 4 * (id % 8));
        end
        default: ;
      endcase
    endfunction

    // Cut, or grow with random bytes
    function void resize(int length);
      int old = data.size();
      data = new[length](data);
      for (int i = old; i < length; i++) data[i] = byte'($urandom);
    endfunction

    // The same frame with its results, for one branch of the model
    function bqt_cls_frame result_copy();
      bqt_cls_frame f = copy();
      f.id          = id;
      f.timestamp   = timestamp;
      f.offer_cycle = offer_cycle;
      f.last_cycle  = last_cycle;
      f.seq         = seq;
      f.reason      = reason;
      f.qid         = qid;
      f.prio        = prio;
      f.color       = color;
      return f;
    endfunction

    function string result_text();
      return $sformatf("%0d:%0d/%0d/%0d/%0d;", id, reason, qid, prio, color);
    endfunction

    function bqt_cls_frame copy();
      bqt_cls_frame f = new();
      f.name       = name;
      f.data       = data;
      f.port       = port;
      f.mac_error  = mac_error;
      f.keep_fault = keep_fault;
      f.gap_before  = gap_before;
      f.start_cycle = start_cycle;
      f.pfc_prio    = pfc_prio;
      return f;
    endfunction
  endclass

  // One outcome of a write that frames may or may not have seen: the model
  // state after it and the kept frames it still owes
  class bqt_cls_branch;
    int           handle;
    bqt_cls_frame owed[$];
    string        results;
  endclass

  class bqt_cls_frame_library;
    string        names[$];
    int           first[$];
    int           lengths[$];
    byte unsigned bytes[$];

    function int load(string path);
      int         fd;
      int         code;
      string      header;
      string      name;
      int         length;
      bit [511:0] word;
      fd = $fopen(path, "r");
      if (fd == 0) return -1;
      code = $fgets(header, fd);
      while (!$feof(fd)) begin
        code = $fscanf(fd, "%s %d", name, length);
        if (code != 2) break;
        names.push_back(name);
        lengths.push_back(length);
        first.push_back(bytes.size());
        for (int b = 0; b < (length + 63) / 64; b++) begin
          code = $fscanf(fd, "%h", word);
          for (int i = 0; i < 64 && 64 * b + i < length; i++) bytes.push_back(word[8*i+:8]);
        end
      end
      $fclose(fd);
      return names.size();
    endfunction

    function int size();
      return names.size();
    endfunction

    function bqt_cls_frame make(int index);
      bqt_cls_frame f = new();
      f.name = names[index];
      f.data = new[lengths[index]];
      for (int i = 0; i < lengths[index]; i++) f.data[i] = bytes[first[index] + i];
      return f;
    endfunction

    // Indexes of the frames whose name starts with the prefix
    function void find(string prefix, ref int found[$]);
      found.delete();
      for (int i = 0; i < names.size(); i++) begin
        if (names[i].len() >= prefix.len() && names[i].substr(0, prefix.len() - 1) == prefix) begin
          found.push_back(i);
        end
      end
    endfunction
  endclass

endpackage

// ============================================================================
// bqt_tb_pkg.sv
// Testbench types, frame library and model imports
// ============================================================================

package bqt_tb_pkg;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  import "DPI-C" function void bqt_model_init(input int ports, input int sites, input int services);
  import "DPI-C" function void bqt_model_reset();
  import "DPI-C" function void bqt_model_apb_reset();
  import "DPI-C" function int bqt_model_reg_write(input int addr, input int data);
  import "DPI-C" function int bqt_model_reg_read(input int addr, output int data);
  import "DPI-C" function void bqt_model_read_begin(input int addr);
  import "DPI-C" function int bqt_model_read_end(input int addr, input int value, input int slverr,
                                                 input int compare);
  import "DPI-C" function void bqt_model_write_end(input int addr);
  import "DPI-C" function void bqt_model_port_rate(input int port, input int mbps);
  import "DPI-C" function void bqt_model_latency_check(input int enable);
  import "DPI-C" function void bqt_model_mac_held(input int port, input int held);
  import "DPI-C" function int bqt_model_in_beat(input longint cycle, input bit [511:0] data,
                                                input longint keep, input int last,
                                                input bit [102:0] tuser);
  import "DPI-C" function int bqt_model_decision(input longint cycle, input int qid,
                                                 input int in_port, input int accepted,
                                                 input int reason);
  import "DPI-C" function int bqt_model_enq_pool(input int queue_index, input int pool);
  import "DPI-C" function int bqt_model_out_beat(input longint cycle, input int port,
                                                 input bit [511:0] data, input longint keep,
                                                 input int last, input bit [81:0] tuser);
  import "DPI-C" function int bqt_model_tick(input longint cycle);
  import "DPI-C" function int bqt_model_xoff_sample(input longint cycle, input bit [127:0] xoff);
  import "DPI-C" function int bqt_model_outstanding();
  import "DPI-C" function int bqt_model_errors();
  import "DPI-C" function string bqt_model_message();
  import "DPI-C" function longint bqt_model_stat(input int kind, input int index);
  import "DPI-C" function int bqt_model_xoff(input int pair);
  import "DPI-C" function int bqt_model_egress_port(input int queue_index);
  import "DPI-C" function int bqt_model_port_frames(input int port);
  import "DPI-C" function void bqt_model_fluid_clear();
  import "DPI-C" function void bqt_model_fluid_backlog(input int queue_index, input real mean_frame);
  import "DPI-C" function void bqt_model_fluid_solve();
  import "DPI-C" function real bqt_model_fluid_queue(input int queue_index);
  import "DPI-C" function real bqt_model_fluid_node(input int node);
  import "DPI-C" function longint bqt_model_service_bound(input int service, input int max_frame);
  import "DPI-C" function void bqt_crc_begin();
  import "DPI-C" function void bqt_crc_beat(input bit [511:0] data, input int bytes);
  import "DPI-C" function int bqt_crc_end();
  import "DPI-C" function void bqt_model_express_race(input int open);
  import "DPI-C" function longint bqt_model_express_race_decisions();
  import "DPI-C" function void bqt_model_lfsr_race(input int open);
  import "DPI-C" function longint bqt_model_lfsr_race_checked();

  localparam int READ_EXACT  = 0;
  localparam int READ_ANY    = 1;
  localparam int READ_SLVERR = 2;
  localparam int READ_RANGE  = 3;

  localparam int STAT_Q_ACCEPTED     = 0;
  localparam int STAT_Q_DROPPED      = 1;
  localparam int STAT_Q_TX_FRAMES    = 2;
  localparam int STAT_Q_TX_BYTES     = 3;
  localparam int STAT_P_TX_FRAMES    = 4;
  localparam int STAT_P_TX_BYTES     = 5;
  localparam int STAT_P_EXPRESS      = 6;
  localparam int STAT_DROP_REASON    = 7;
  localparam int STAT_DECISIONS      = 8;
  localparam int STAT_AMBIGUOUS      = 9;
  localparam int STAT_EXPRESS_WORST  = 10;
  localparam int STAT_EXPRESS_COUNT  = 11;
  localparam int STAT_ADMITTED       = 12;
  localparam int STAT_POOL_USED      = 13;
  localparam int STAT_PAIR_SHARED    = 14;
  localparam int STAT_PAIR_HEADROOM  = 15;
  localparam int STAT_LOSSLESS_DROPS = 16;
  localparam int STAT_EXPRESS_SLACK  = 17;
  localparam int STAT_XOFF_CHECKED   = 18;
  localparam int STAT_RANGE_READS    = 19;
  localparam int STAT_XOFF_ASSERTED  = 20;

  // ==========================================================================
  // Register addresses
  // ==========================================================================

  localparam int REG_ID          = 'h0_0000;
  localparam int REG_STATUS      = 'h0_0004;
  localparam int REG_SCRATCH     = 'h0_0008;
  localparam int REG_FREE_CELLS  = 'h0_000C;
  localparam int REG_DROP_COUNT  = 'h0_0100;
  localparam int REG_PORT_STATS  = 'h0_0200;
  localparam int ADM_LOSSLESS    = 'h1_0000;
  localparam int ADM_SHARED_LIM  = 'h1_0004;
  localparam int ADM_EXPRESS_LIM = 'h1_0008;
  localparam int ADM_EXPRESS_MAX = 'h1_000C;
  localparam int ADM_SHARED_USED = 'h1_0010;
  localparam int ADM_HEAD_USED   = 'h1_0014;
  localparam int ADM_EXPR_USED   = 'h1_0018;
  localparam int ADM_LFSR        = 'h1_001C;
  localparam int ADM_PORT_MAX    = 'h1_0040;
  localparam int ADM_PAIR        = 'h1_0100;
  localparam int ADM_PAIR_STATS  = 'h1_0300;
  localparam int ADM_WRED        = 'h1_0400;
  localparam int ADM_QCFG        = 'h2_0000;
  localparam int SCH_PRIO_MAP    = 'h3_0000;
  localparam int SCH_VMISS       = 'h3_0004;
  localparam int SCH_PORT_SITES  = 'h3_0040;
  localparam int SCH_SITE_SVCS   = 'h3_0400;
  localparam int SCH_SITE_QUANT  = 'h3_0800;
  localparam int SCH_SVC_PARENT  = 'h3_1000;
  localparam int SCH_SVC_QUANT   = 'h3_2000;
  localparam int SCH_QUEUE_QUANT = 'h3_8000;
  localparam int SHP_NODE        = 'h4_0000;
  localparam int SHP_XCAP        = 'h4_6000;
  localparam int SHP_OVERHEAD    = 'h4_7000;
  localparam int SHP_LEVEL       = 'h4_8000;
  localparam int DEQ_PORT_CTRL   = 'h5_0000;
  localparam int DEQ_CREDITS     = 'h5_0040;
  localparam int DEQ_CREDIT_ERR  = 'h5_0080;
  localparam int QSTAT           = 'h8_0000;

  localparam int EXPRESS_BASE    = 8192;
  localparam int TOTAL_CELLS     = 16384;

  // ==========================================================================
  // Frames
  // ==========================================================================

  localparam int KIND_UDP        = 0;
  localparam int KIND_SYNC       = 1;
  localparam int KIND_FOLLOW_UP  = 2;
  localparam int KIND_DELAY_REQ  = 3;
  localparam int KIND_PDELAY_REQ = 4;
  localparam int TAG_BYTE        = 42;

  class bqt_frame;
    int              kind;
    int              length;
    bit [511:0]      beat_data[];
    longint unsigned keep_override[int];
    int              extra_beats;
    int              qid;
    int              in_port;
    int              prio;
    int              color;
    int              tag;
    bit [79:0]       timestamp;
    longint          sop_cycle;
    longint          accept_cycle = -1;

    function int beats();
      int count = (length + 63) / 64;
      if (count == 0) count = 1;
      return count + extra_beats;
    endfunction

    function longint unsigned keep_of(int beat);
      int full = (length + 63) / 64;
      int rest;
      if (keep_override.exists(beat)) return keep_override[beat];
      if (beat >= full) return 64'h0;
      rest = length - 64 * beat;
      if (rest >= 64) return '1;
      return (64'h1 << rest) - 1;
    endfunction

    function bit [511:0] data_of(int beat);
      if (beat < beat_data.size()) return beat_data[beat];
      return '0;
    endfunction

    function void set_byte(int index, byte unsigned value);
      beat_data[index / 64][8*(index%64)+:8] = value;
    endfunction

    // The tag makes every UDP frame unique, and the FCS is rewritten to match
    function void stamp(int value);
      int covered;
      int fcs;
      tag = value;
      if (kind != KIND_UDP || length < TAG_BYTE + 8) return;
      for (int i = 0; i < 4; i++) set_byte(TAG_BYTE + i, byte'(value >> (8 * i)));
      bqt_crc_begin();
      covered = length - 4;
      for (int b = 0; b * 64 < covered; b++) begin
        bqt_crc_beat(beat_data[b], (covered - 64 * b) > 64 ? 64 : covered - 64 * b);
      end
      fcs = bqt_crc_end();
      for (int i = 0; i < 4; i++) set_byte(covered + i, byte'(fcs >> (8 * i)));
    endfunction
  endclass

  class bqt_frame_library;
    int         kind[$];
    int         length[$];
    int         first[$];
    bit [511:0] beats[$];

    function int load(string path);
      int         fd;
      int         code;
      int         frame_kind;
      int         frame_length;
      string      header;
      bit [511:0] word;
      fd = $fopen(path, "r");
      if (fd == 0) return -1;
      code = $fgets(header, fd);
      while (!$feof(fd)) begin
        code = $fscanf(fd, "%d %d", frame_kind, frame_length);
        if (code != 2) break;
        kind.push_back(frame_kind);
        length.push_back(frame_length);
        first.push_back(beats.size());
        for (int b = 0; b < (frame_length + 63) / 64; b++) begin
          code = $fscanf(fd, "%h", word);
          beats.push_back(word);
        end
      end
      $fclose(fd);
      return kind.size();
    endfunction

    function int size();
      return kind.size();
    endfunction

    // Index of a random frame of the given kind and length (0 takes any length)
    function int pick(int frame_kind, int frame_length);
      int found[$];
      for (int i = 0; i < kind.size(); i++) begin
        if (kind[i] == frame_kind && (frame_length == 0 || length[i] == frame_length)) begin
          found.push_back(i);
        end
      end
      if (found.size() == 0) return -1;
      return found[$urandom_range(found.size() - 1)];
    endfunction

    function bqt_frame make(int index);
      bqt_frame f = new();
      int count = (length[index] + 63) / 64;
      f.kind   = kind[index];
      f.length = length[index];
      f.beat_data = new[count];
      for (int b = 0; b < count; b++) f.beat_data[b] = beats[first[index] + b];
      return f;
    endfunction
  endclass

endpackage

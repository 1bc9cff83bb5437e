// ============================================================================
// bqt_cls_test_registers.svh
// Random words into every register and table entry
// ============================================================================

// Every register of the map and the first address past each table, with
// the policers apart
function automatic void register_map(ref int addrs[$], ref int policers[$]);
  addrs = '{REG_ID, REG_STATUS, REG_SCRATCH, reg_addr(CLS_WIN_POLICE, CLS_LEVEL_C),
            reg_addr(CLS_WIN_POLICE, CLS_LEVEL_P)};
  for (int p = 0; p <= PORTS; p++) begin
    for (int k = 0; k < 16; k++) addrs.push_back(reg_port_count(p, k));
    addrs.push_back(reg_port_ctrl(p));
    for (int k = 0; k < 8; k++) addrs.push_back(reg_port_dscp(p, k));
  end
  for (int m = 0; m <= CFG.cos_maps; m++) begin
    for (int i = 0; i < COS_ENTRIES; i++) addrs.push_back(reg_cos(m, i));
  end
  for (int s = 0; s <= CFG.services; s++) begin
    addrs.push_back(reg_service(s));
    policers.push_back(reg_spolicer(s));
    for (int offset = 0; offset < 64; offset += 4) addrs.push_back(reg_svc_count(s, offset));
  end
  for (int e = 0; e <= cfg_flow_entries(CFG); e++) begin
    addrs.push_back(reg_flow_service(e));
    addrs.push_back(reg_flow_key(e));
  end
  for (int n = 0; n <= CFG.profiles; n++) begin
    for (int k = 0; k < 4; k++) addrs.push_back(reg_profile(n, k));
  end
  for (int q = 0; q <= cfg_policers(CFG); q++) policers.push_back(reg_cpolicer(q));
endfunction

// Bits that may read one, from the field tables of the specification
function automatic int unsigned register_bits(input int addr);
  int offset = addr & 'hFFFF;
  case (addr >> 16)
    0: return offset == int'(CLS_STATUS) ? 1 : '1;
    1: begin
      if (offset < int'(CLS_PORT_DSCP)) return 'h7F | ((CFG.services - 1) << 16);
      if (offset < int'(CLS_COS_BASE)) return 'h7777_7777;
      if (offset < int'(CLS_SVC_BASE)) return 'h1F;
      if (offset < int'(CLS_FLOW_BASE)) return ~'h78 | ((CFG.cos_maps - 1) << 3);
      return offset % 8 == 0 ? CFG.services - 1 : 'hBFFF_FFFF;
    end
    2: begin
      if (offset < int'(CLS_LEVEL_C)) return offset % 16 == 8 ? 'h1F_FFFF : offset % 16 == 12 ? 'hFF1F_FFFF : '1;
      if (offset < int'(CLS_SPOL_BASE)) return 'h1F_FFFF;
      return CFG.profiles - 1;
    end
    default: return offset % 8 == 4 && offset % 64 >= 'h10 ? 'hFFFF : '1;
  endcase
endfunction

task automatic test_registers();
  int addrs[$];
  int policers[$];
  int reads[$];
  int rounds  = 2;
  int unmapped;
  int checked;

  void'($value$plusargs("REGISTER_ROUNDS=%d", rounds));
  register_map(addrs, policers);

  // Policers are written after the profiles, because the model has no sweep
  // and a sweep fill clamps a full bucket to its profile's new burst
  for (int round = 0; round < rounds; round++) begin
    addrs.shuffle();
    policers.shuffle();
    foreach (addrs[i]) reg_write(addrs[i], $urandom);
    foreach (policers[i]) reg_write(policers[i], $urandom);
    reads = {addrs, policers};
    reads.shuffle();

    // A second read of an address leaves the model as one read does
    foreach (reads[i]) begin
      int          data;
      int unsigned predicted;
      reg_read(reads[i], data);
      if (bqt_cls_model_read(reads[i], predicted) == 0) begin
        unmapped++;
        if (data != 0) tb_error($sformatf("unmapped register %05h reads %08h", reads[i], data));
      end else begin
        checked++;
        if ((data & ~register_bits(reads[i])) != 0) begin
          tb_error($sformatf("register %05h reads %08h with reserved bits %08h set", reads[i], data,
                             data & ~register_bits(reads[i])));
        end
      end
    end
  end
  $display("[%0d] %0d register reads checked, %0d unmapped reads", cycle, checked, unmapped);
endtask

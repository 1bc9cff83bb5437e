// ============================================================================
// bqt_test_table_edges.svh
// First and last entries of every register table
// ============================================================================

// One register table: base, entry stride, entry count and the RW words of
// an entry as byte offsets
typedef struct {
  string name;
  int    base;
  int    stride;
  int    count;
  int    words[$];
} edge_table_t;

// Writes two patterns to the first and last entries, then reads them back
// with the words just outside the table. The model gives the read data and
// pslverr of every access.
task automatic edge_check(input edge_table_t table_entry);
  int data;
  int first = table_entry.base;
  int last  = table_entry.base + table_entry.stride * (table_entry.count - 1);

  foreach (table_entry.words[i]) begin
    reg_write(first + table_entry.words[i], 'h5A5A_5A5A ^ (i << 4));
    reg_write(last + table_entry.words[i], 'h3C3C_3C3C ^ (i << 4));
  end

  reg_read(first - 4, data);
  foreach (table_entry.words[i]) begin
    reg_read(first + table_entry.words[i], data);
    reg_read(last + table_entry.words[i], data);
  end
  reg_read(last + table_entry.stride, data);
  $display("[%0d] table edges: %s, entries 0 and %0d", cycle, table_entry.name, table_entry.count - 1);
endtask

task automatic test_table_edges();
  edge_table_t tables[$];
  int          queues = 8 * CFG.services;
  int          nodes  = PORTS + CFG.sites + CFG.services;
  int          errors_before;

  // Both patterns leave bit 0 clear, so no port or queue is enabled
  tables.push_back('{"ADM PORT_MAX", ADM_PORT_MAX, 4, PORTS, '{0}});
  tables.push_back('{"ADM pair thresholds", ADM_PAIR, 16, 2 * PORTS, '{0, 4, 8}});
  tables.push_back('{"ADM WRED colors", ADM_WRED, 16, 3, '{0, 4, 8}});
  tables.push_back('{"ADM WRED profiles", ADM_WRED, 64, CFG.wred_profiles, '{0, 4, 8, 'h30}});
  tables.push_back('{"ADM QCFG", ADM_QCFG, 4, queues, '{0}});
  tables.push_back('{"SCH PORT_SITES", SCH_PORT_SITES, 4, PORTS, '{0}});
  tables.push_back('{"SCH SITE_SERVICES", SCH_SITE_SVCS, 4, CFG.sites, '{0}});
  tables.push_back('{"SCH SITE_QUANTUM", SCH_SITE_QUANT, 4, CFG.sites, '{0}});
  tables.push_back('{"SCH SERVICE_PARENT", SCH_SVC_PARENT, 4, CFG.services, '{0}});
  tables.push_back('{"SCH SERVICE_QUANTUM", SCH_SVC_QUANT, 4, CFG.services, '{0}});
  tables.push_back('{"SCH QUEUE_QUANTUM", SCH_QUEUE_QUANT + 8, 32, CFG.services, '{0, 'h14}});
  tables.push_back('{"SHP node", SHP_NODE, 16, nodes, '{0, 4, 8, 'hC}});
  tables.push_back('{"SHP express cap", SHP_XCAP, 16, PORTS, '{0, 4}});
  tables.push_back('{"SHP OVERHEAD", SHP_OVERHEAD, 4, PORTS, '{0}});
  tables.push_back('{"DEQ PORT_CTRL", DEQ_PORT_CTRL, 4, PORTS, '{0}});

  errors_before = error_count;
  foreach (tables[i]) edge_check(tables[i]);

  // Pair statistics: HEADROOM_HWM clears on any write, XOFF_COUNT refuses one
  reg_write(ADM_PAIR_STATS, 1);
  reg_write(ADM_PAIR_STATS + 4, 1);
  reg_write(ADM_PAIR_STATS + 8 * (2 * PORTS - 1), 1);
  reg_write(ADM_PAIR_STATS + 8 * (2 * PORTS - 1) + 4, 1);
  for (int offset = -4; offset <= 16 * PORTS; offset += 4) begin
    int data;
    if (offset > 8 && offset < 8 * (2 * PORTS - 1)) continue;
    reg_read(ADM_PAIR_STATS + offset, data);
  end

  $display("[%0d] table edges: %0d tables, %0d errors", cycle, tables.size(), error_count - errors_before);
endtask

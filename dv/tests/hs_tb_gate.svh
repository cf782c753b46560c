// Test short enough to run on the synthesized netlist

// One of each path through the units: a read miss with its fill, a hit, a
// write, an atomic, a clean by address of the dirty line, and a dirty
// eviction. Partition 1 holds way 0 alone, so one read evicts.
task automatic test_gate_paths();
  int unsigned set = 21;
  hs_addr_t addr = make_addr(3, set);
  hs_addr_t victim = make_addr(4, set + 1);
  hs_addr_t other = make_addr(5, set + 1);
  int unsigned hits;
  int unsigned writebacks;
  bit error;
  bit [31:0] status;

  maint_irq_only();
  reg_write(reg_part(1), 32'h0000_0001);

  void'(read_line(addr, 12'h100, make_user(16'h1000, 1)));
  wait_idle();
  check(stat_outcome[OUT_HIT] == 0, "gate_paths: first read misses");
  hits = stat_outcome[OUT_HIT];
  void'(read_line(addr, 12'h101, make_user(16'h1000, 1)));
  wait_idle();
  check(stat_outcome[OUT_HIT] == hits + 1, "gate_paths: second read hits");

  void'(write_line(addr, 12'h102, make_user(16'h1001, 1)));
  wait_idle();
  void'(u_req.atomic(12'h103, addr + 16, 3, atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD),
                     make_user(16'h1002, 1), random_bytes()));
  wait_idle();

  writebacks = sb.writebacks_checked;
  maint_start(MAINT_CLEAN, MAINT_MODE_ADDR, addr, set, 0, error);
  check(!error, "gate_paths: START answered OKAY");
  maint_wait(1, status, "gate_paths clean");
  maint_clear("gate_paths clean");
  wait_idle();
  check(sb.writebacks_checked == writebacks + 1, "gate_paths: the clean writes the line back");

  void'(write_line(victim, 12'h104, make_user(16'h1003, 1)));
  wait_idle();
  void'(read_line(other, 12'h105, make_user(16'h1004, 1)));
  wait_idle();
  check(sb.writebacks_checked == writebacks + 2, "gate_paths: the eviction writes the line back");
  void'(read_line(addr, 12'h106, make_user(16'h1000, 1)));
  wait_idle();
  check_counters();
endtask

task automatic run_gate_test(string name, output bit found);
  found = 1;
  case (name)
    "gate_paths": test_gate_paths();
    default:      found = 0;
  endcase
endtask

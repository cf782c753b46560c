// Field decode of the RW registers and the policy blocks

// A leader count is clamped on its 12-bit field, not on the written word
task automatic test_leaders_field();
  bit [31:0] value;
  reg_write(REG_LEADERS_MIN, 32'h0000_1003);
  reg_read(REG_LEADERS_MIN, value);
  check(value == 32'd3, $sformatf(
        "LEADERS_MIN reads %0d after a write of 0x00001003, expected 3", value));
  reg_write(reg_leaders(0), 32'hffff_f005);
  reg_read(reg_leaders(0), value);
  check(value == 32'd5, $sformatf(
        "LEADERS[0] reads %0d after a write of 0xFFFFF005, expected 5", value));
endtask

// All ones, both alternating patterns, then values just past each field
task automatic field_sweep(bit [11:0] addr, bit [31:0] extra[$] = {});
  bit [31:0] patterns[$] = {32'hffff_ffff, 32'haaaa_aaaa, 32'h5555_5555};
  foreach (extra[i]) patterns.push_back(extra[i]);
  foreach (patterns[i]) reg_write_check(addr, patterns[i]);
endtask

task automatic policy_sweep(int unsigned p);
  bit [31:0] threshold_edges[$] = {32'h0000_1000, 32'hffff_efff, 32'h0000_0fff, 32'hffff_f000};
  for (int f = 0; f < NUM_HASHED; f++)
  field_sweep(reg_pol(p, POL_FEAT + 12'(4 * f)), {
              32'h0000_0007, 32'(sampler_ways(p) + 1) << 8, 32'h0000_3f00, 32'h0000_4000});
  field_sweep(reg_pol(p, POL_PC_TABLES), {32'h2});
  field_sweep(reg_pol(p, POL_T_BYPASS), threshold_edges);
  field_sweep(reg_pol(p, POL_T_REVIVE), threshold_edges);
  field_sweep(reg_pol(p, POL_THETA), threshold_edges);
  field_sweep(reg_pol(p, POL_F_INSERT), threshold_edges);
  for (int i = 0; i < 4; i++) field_sweep(reg_pol(p, POL_PI_HIT + 12'(4 * i)), threshold_edges);
  for (int i = 0; i < 3; i++) field_sweep(reg_pol(p, POL_PI_INS + 12'(4 * i)), threshold_edges);
  field_sweep(reg_pol(p, POL_TAU_HIT), {32'h0010_1010, 32'h0020_2020});
  field_sweep(reg_pol(p, POL_TAU_INS), {32'h0010_1010, 32'h0020_2020});
  field_sweep(reg_pol(p, POL_SAMPLE_OFFSET), {
              32'h1 << SET_W, (32'h1 << SET_W) - 1, 32'h0000_07ff, 32'h0000_0800});
endtask

task automatic test_reg_fields();
  bit [31:0] leader_edges[$] = {32'(NUM_SETS), 32'(NUM_SETS + 1), 32'h0000_1000};
  bit [31:0] maint_patterns[$] = {32'hffff_ffff, 32'h2aaa_aaaa, 32'h5555_5555, 32'h7fff_fff0};

  // Both alternating patterns of CTRL set RESEED, so it goes first, while
  // the leader counts are still their reset values
  field_sweep(REG_CTRL, {32'h4});

  for (int p = 0; p < NUM_POLICIES; p++) policy_sweep(p);
  for (int n = 0; n < NUM_PARTS; n++) field_sweep(reg_part(n), {32'h1 << NUM_WAYS});

  field_sweep(REG_STEAL_THRESHOLD);
  reg_write(REG_STEAL_THRESHOLD, 32'h0);
  field_sweep(REG_IRQ_ENABLE, {32'h0000_0080, 32'h0000_0200});
  reg_write(REG_IRQ_ENABLE, 32'h0);

  field_sweep(REG_MAINT_ADDR_LO);
  field_sweep(REG_MAINT_ADDR_HI, {32'h0001_0000});
  field_sweep(REG_MAINT_SETWAY, {32'h0010_0800});

  // MAINT_CTRL is written with START clear, because 0xAAAAAAAA would start a
  // full flush. The all-ones write names the reserved mode and completes at
  // once.
  foreach (maint_patterns[i]) reg_write_check(REG_MAINT_CTRL, maint_patterns[i]);
  u_apb.write(REG_MAINT_STATUS, (32'h1 << MAINT_STATUS_DONE) | (32'h1 << MAINT_STATUS_ERROR));
  u_apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE);

  field_sweep(REG_LEADERS_MIN, leader_edges);
  for (int p = 0; p < NUM_POLICIES; p++) field_sweep(reg_leaders(p), leader_edges);
endtask

// Dispatch
task automatic run_field_test(string name, output bit found);
  found = 1;
  case (name)
    "leaders_field": test_leaders_field();
    "reg_fields":    test_reg_fields();
    default:         found = 0;
  endcase
endtask

// Test bodies of tb_system, included inside the module

// Register table
logic [15:0] reg_addr[$];
logic [31:0] reg_reset[$];
logic [31:0] reg_mask[$];
access_e reg_access[$];
bit reg_window[$];
string reg_name[$];
logic [31:0] reg_model[$];

function automatic void add_reg(input logic [15:0] addr, input string name, input access_e access,
                                input logic [31:0] reset, input logic [31:0] mask,
                                input bit window = 1'b0);
  reg_addr.push_back(addr);
  reg_name.push_back(name);
  reg_access.push_back(access);
  reg_reset.push_back(reset);
  reg_mask.push_back(mask);
  reg_window.push_back(window);
  reg_model.push_back(reset);
endfunction

function automatic void build_reg_table();
  add_reg(A_ID, "ID", RO, 32'h5743_4750, '0);
  add_reg(A_VERSION, "VERSION", RO, 32'h0001_0000, '0);
  add_reg(A_CTRL, "CTRL", RW, 32'h1, 32'h1);
  add_reg(A_PORT_ENABLE, "PORT_ENABLE", RW, 32'h0, 32'h3FF);
  add_reg(A_DOMAIN_ENABLE, "DOMAIN_ENABLE", RW, 32'h1, 32'hF);
  add_reg(A_EXT_PORT_CFG, "EXT_PORT_CFG", RW, 32'h0, 32'hF);
  add_reg(A_CLOCK_ID_LO, "CLOCK_ID_LO", RW, 32'h0, 32'hFFFF_FFFF);
  add_reg(A_CLOCK_ID_HI, "CLOCK_ID_HI", RW, 32'h0, 32'hFFFF_FFFF);
  add_reg(A_MAC_BASE_LO, "MAC_BASE_LO", RW, 32'h0, 32'hFFFF_FFFF);
  add_reg(A_MAC_BASE_HI, "MAC_BASE_HI", RW, 32'h0, 32'h0000_FFFF);
  add_reg(A_LCLK_INCREMENT, "LCLK_INCREMENT", RW, 32'h0002_38E4, 32'h00FF_FFFF);
  add_reg(A_LCLK_LOAD_SEC_LO, "LCLK_LOAD_SEC_LO", RW, 32'h0, 32'hFFFF_FFFF);
  add_reg(A_LCLK_LOAD_SEC_HI, "LCLK_LOAD_SEC_HI", RW, 32'h0, 32'h0000_FFFF);
  add_reg(A_LCLK_LOAD_NS, "LCLK_LOAD_NS", RW, 32'h0, 32'h3FFF_FFFF);
  add_reg(A_LCLK_LOAD, "LCLK_LOAD", WO, 32'h0, 32'h0);
  add_reg(A_LCLK_SNAP, "LCLK_SNAP", WO, 32'h0, 32'h0);
  add_reg(A_LCLK_SEC_LO, "LCLK_SEC_LO", RO, 32'h0, '0);
  add_reg(A_LCLK_SEC_HI, "LCLK_SEC_HI", RO, 32'h0, '0);
  add_reg(A_LCLK_NS, "LCLK_NS", RO, 32'h0, '0);
  add_reg(16'h0050, "MLD_THRESHOLD", RW, 32'd800, 32'hFFFF_FFFF);
  add_reg(16'h0054, "PDELAY_CFG", RW, 32'h012C_0909, 32'hFFFF_FFFF);
  add_reg(16'h0058, "TIMEOUTS", RW, 32'h00FD_0303, 32'h00FF_FFFF);
  add_reg(16'h0060, "DOMAIN_NUMBER", RW, 32'h0302_0100, 32'hFFFF_FFFF);
  add_reg(16'h0064, "ONE_STEP_ENABLE", RW, 32'h0, 32'h3FF);
  add_reg(16'h0068, "GPTP_CAPABLE_TIMEOUT", RW, 32'h9, 32'hFF);
  add_reg(16'h006C, "TIME_BUS_DOMAIN", RW, 32'h0, 32'h3);
  add_reg(A_IRQ_STATUS, "IRQ_STATUS", W1C, 32'h0, 32'h3FFF);
  add_reg(A_IRQ_ENABLE, "IRQ_ENABLE", RW, 32'h0, 32'h3FFF);
  add_reg(A_PORT_UP, "PORT_UP", RO, 32'h0, '0);
  add_reg(A_AS_CAPABLE, "AS_CAPABLE", RO, 32'h0, '0);
  for (int d = 0; d < ND; d++)
    add_reg(A_ROLE + 16'(4 * d), $sformatf("ROLE_%0d", d), RO, 32'h0, '0);
  add_reg(A_LAST_DISCARD, "LAST_DISCARD", RO, 32'h0, '0);
  for (int d = 0; d < ND; d++) begin
    add_reg(16'h00A0 + 16'(8 * d), $sformatf("PRIORITY_%0d", d), RW, 32'hF8FE_F8F6, 32'hFFFF_FFFF);
    add_reg(16'h00A4 + 16'(8 * d), $sformatf("CLOCK_QUALITY_%0d", d), RW, 32'h00A0_436A,
            32'h00FF_FFFF);
  end
  for (int p = 0; p < NP; p++) begin
    add_reg(16'h0100 + 16'(32 * p), $sformatf("INGRESS_LATENCY_%0d", p), RW, 0, 32'hFFFF_FFFF);
    add_reg(16'h0104 + 16'(32 * p), $sformatf("EGRESS_LATENCY_%0d", p), RW, 0, 32'hFFFF_FFFF);
    add_reg(16'h0108 + 16'(32 * p), $sformatf("LOG_PDELAY_INTERVAL_%0d", p), RW, 0, 32'hFF);
  end
  for (int p = 0; p < NP; p++) begin
    for (int d = 0; d < ND; d++) begin
      logic [15:0] base;
      base = A_WINDOW + 16'(16 * (4 * p + d));
      add_reg(base, $sformatf("DESIRED_ROLE_%0d_%0d", p, d), RW, 32'h0, 32'h3, 1'b1);
      add_reg(base + 4, $sformatf("LOG_SYNC_INTERVAL_%0d_%0d", p, d), RW, 32'hFD, 32'hFF, 1'b1);
      add_reg(base + 8, $sformatf("LOG_ANNOUNCE_INTERVAL_%0d_%0d", p, d), RW, 32'h0, 32'hFF, 1'b1);
      add_reg(base + 12, $sformatf("LOG_SIGNALING_INTERVAL_%0d_%0d", p, d), RW, 32'h0, 32'hFF,
              1'b1);
    end
  end
endfunction

function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
  logic [31:0] mask;
  for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
  return mask;
endfunction

// Value after a write of data with strobes strb, from the rules of the map
function automatic logic [31:0] written_value(input int index, input logic [31:0] old,
                                              input logic [31:0] data, input logic [3:0] strb);
  if (reg_access[index] != RW) return old;
  if (reg_window[index]) return strb[0] ? data & reg_mask[index] : old;
  // EGRESS_LATENCY of a port with its ONE_STEP_ENABLE bit set keeps its value
  if (reg_addr[index] >= 16'h0104 && reg_addr[index] < 16'h0104 + 16'h0140 &&
      reg_addr[index][4:0] == 5'h04 &&
      reg_model[reg_index(16'h0064)][(reg_addr[index] - 16'h0104) >> 5]) begin
    return old;
  end
  return ((old & ~strobe_mask(strb)) | (data & strobe_mask(strb))) & reg_mask[index];
endfunction

function automatic int reg_index(input logic [15:0] addr);
  for (int i = 0; i < reg_addr.size(); i++) if (reg_addr[i] == addr) return i;
  return -1;
endfunction

// Addresses outside the map
logic [15:0] unmapped[$];

function automatic void build_unmapped();
  logic [15:0] list[] = '{
      16'h0001, 16'h0002, 16'h0003, 16'h000A, 16'h004C, 16'h005C, 16'h0078, 16'h007C, 16'h00C0, 16'h00C4, 16'h00FC, 16'h010C, 16'h0110,
      16'h011C, 16'h013C, 16'h0240, 16'h0244, 16'h0248, 16'h0300, 16'h03FC, 16'h0401,
      16'h0402, 16'h0680, 16'h0684, 16'h07FC, 16'h0800, 16'h0FFC, 16'h1001, 16'h13F4,
      16'h13F8, 16'h13FC, 16'h1400, 16'h1FFC, 16'h23F4, 16'h23FC, 16'h2400, 16'h3000,
      16'h33FC, 16'h3402, 16'h3801, 16'h3FFE, 16'h4000, 16'h8000, 16'hFFFC, 16'hFFFF
  };
  foreach (list[i]) unmapped.push_back(list[i]);
endfunction

// Every register against its model value
task automatic sweep_registers(input string when);
  logic [31:0] data;
  for (int i = 0; i < reg_addr.size(); i++) begin
    reg_read(reg_addr[i], data);
    check(data === reg_model[i], $sformatf(
          "%s: %s (0x%04h) read 0x%08h, expected 0x%08h", when, reg_name[i], reg_addr[i], data,
          reg_model[i]));
  end
endtask

task automatic sweep_counters(input string when);
  logic [31:0] data;
  for (int i = 0; i < 256; i++) begin
    reg_read(A_COUNTER + 16'(4 * i), data, (i < NUM_COUNTERS) ? OKAY : SLVERR);
    check(data === 0, $sformatf("%s: COUNTER %0d read 0x%08h, expected 0", when, i, data));
    reg_read(A_COUNTER_CLR + 16'(4 * i), data, (i < NUM_COUNTERS) ? OKAY : SLVERR);
    check(data === 0, $sformatf("%s: COUNTER_CLR %0d read 0x%08h, expected 0", when, i, data));
  end
endtask

task automatic test_regs();
  logic [31:0] data;
  logic [1:0] resp;
  build_reg_table();
  build_unmapped();

  // Counter clear after reset
  reg_expect(A_CNT_CTRL, 32'h2, "CNT_CTRL right after reset");
  wait_counters_idle();
  reg_expect(A_CNT_CTRL, 32'h0, "CNT_CTRL after the clear");

  // Reset values
  sweep_registers("reset value");
  sweep_counters("after reset");

  // Random writes with random strobes
  u_axil.max_delay = 3;
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < reg_addr.size(); i++) begin
      logic [31:0] value;
      logic [3:0] strb;
      if (reg_access[i] == WO || reg_access[i] == W1C) continue;
      value = $urandom;
      strb  = 4'($urandom);
      if (round == 2) strb = 4'hF;
      u_axil.write(reg_addr[i], value, strb, resp);
      check(resp === OKAY, $sformatf("write %s: resp %b", reg_name[i], resp));
      reg_model[i] = written_value(i, reg_model[i], value, strb);
      reg_read(reg_addr[i], data);
      check(data === reg_model[i], $sformatf(
            "%s (0x%04h) after writing 0x%08h strobes %b: read 0x%08h, expected 0x%08h",
            reg_name[i], reg_addr[i], value, strb, data, reg_model[i]));
    end
  end

  // All ones show the fields, all zeros clear them
  for (int i = 0; i < reg_addr.size(); i++) begin
    if (reg_access[i] != RW) continue;
    reg_write(reg_addr[i], 32'hFFFF_FFFF);
    reg_model[i] = written_value(i, reg_model[i], 32'hFFFF_FFFF, 4'hF);
    reg_expect(reg_addr[i], reg_model[i], {reg_name[i], " written with all ones"});
  end
  sweep_registers("all ones");

  // WO reads zero; command bit clear does nothing; IRQ_STATUS stays clear
  for (int i = 0; i < reg_addr.size(); i++) begin
    if (reg_access[i] == WO) begin
      logic [1:0] expected;
      expected = (reg_addr[i] == A_LCLK_LOAD && reg_model[reg_index(A_PORT_ENABLE)] != 0) ?
          SLVERR : OKAY;
      reg_write(reg_addr[i], 32'hFFFF_FFFE, expected);
      u_axil.write(reg_addr[i], 32'h1, 4'hE, resp);
      check(resp === expected, $sformatf("%s with wstrb[0] low: resp %b", reg_name[i], resp));
      reg_expect(reg_addr[i], 32'h0, reg_name[i]);
    end
  end
  reg_write(A_IRQ_STATUS, 32'hFFFF_FFFF);
  reg_expect(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after a clear of nothing");
  check(irq === 1'b0, "irq high with no interrupt status");

  // RO writes are ignored with OKAY
  for (int i = 0; i < reg_addr.size(); i++) begin
    if (reg_access[i] != RO) continue;
    reg_write(reg_addr[i], $urandom);
  end
  for (int i = 0; i < 256; i += 17) begin
    reg_write(A_COUNTER + 16'(4 * i), 32'hFFFF_FFFF, (i < NUM_COUNTERS) ? OKAY : SLVERR);
    reg_write(A_COUNTER_CLR + 16'(4 * i), 32'hFFFF_FFFF, (i < NUM_COUNTERS) ? OKAY : SLVERR);
  end
  sweep_registers("after writes to read-only registers");

  // Unmapped, unaligned and out-of-range addresses
  foreach (unmapped[i]) begin
    reg_read(unmapped[i], data, SLVERR);
    check(data === 0, $sformatf("unmapped 0x%04h read data 0x%08h", unmapped[i], data));
    reg_write(unmapped[i], $urandom, SLVERR);
  end
  sweep_registers("after unmapped writes");

  // Unit windows: a whole-word write and a write of no byte are taken, any other
  // strobe pattern is refused, and every read is answered. The stand-in units
  // of this build drop writes, so read data is not checked here.
  for (int w = 0; w < 3; w++) begin
    for (int i = 0; i < 256; i += 51) begin
      logic [15:0] addr;
      addr = A_UNIT_WINDOW + 16'(16'h400 * w + 4 * i);
      u_axil.write(addr, $urandom, 4'hF, resp);
      check(resp === OKAY, $sformatf("window write 0x%04h: resp %b", addr, resp));
      u_axil.write(addr, $urandom, 4'h0, resp);
      check(resp === OKAY, $sformatf("window write 0x%04h without strobes: resp %b", addr, resp));
      u_axil.write(addr, $urandom, 4'h3, resp);
      check(resp === SLVERR, $sformatf("window write 0x%04h strobes 0011: resp %b", addr, resp));
      u_axil.read(addr, data, resp);
      check(resp === OKAY, $sformatf("window read 0x%04h: resp %b", addr, resp));
    end
  end
  sweep_registers("after window accesses");

  // BUSY is read-only and CLEAR reads back as zero
  reg_write(A_CNT_CTRL, 32'h2);
  reg_expect(A_CNT_CTRL, 32'h0, "CNT_CTRL after writing BUSY");
  reg_write(A_CNT_CTRL, 32'h1);
  reg_expect(A_CNT_CTRL, 32'h2, "CNT_CTRL while the clear runs");
  wait_counters_idle();
  reg_expect(A_CNT_CTRL, 32'h0, "CNT_CTRL after the clear");
  sweep_counters("after CNT_CTRL.CLEAR");
endtask

// Random AXI4-Lite traffic checked against the same-cycle rules
typedef struct {
  logic [15:0] addr;
  logic [31:0] data;
  logic [3:0] strb;
  longint unsigned hs;
  longint unsigned b;
  logic [1:0] resp;
  bit zero_delay;
} write_rec_t;

typedef struct {
  logic [15:0] addr;
  logic [31:0] data;
  longint unsigned ar;
  longint unsigned r;
  logic [1:0] resp;
  bit zero_delay;
} read_rec_t;

write_rec_t write_log[$];
read_rec_t read_log[$];

task automatic logged_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb);
  write_rec_t rec;
  logic [1:0] resp;
  longint unsigned aw_edge;
  longint unsigned w_edge;
  u_axil.write_timed(addr, data, strb, resp, aw_edge, w_edge, rec.b);
  rec.addr = addr;
  rec.data = data;
  rec.strb = strb;
  rec.hs = (aw_edge > w_edge) ? aw_edge : w_edge;
  rec.resp = resp;
  rec.zero_delay = (u_axil.max_delay == 0);
  write_log.push_back(rec);
endtask

task automatic logged_read(input logic [15:0] addr);
  read_rec_t rec;
  logic [31:0] data;
  logic [1:0] resp;
  u_axil.read_timed(addr, data, resp, rec.ar, rec.r);
  rec.addr = addr;
  rec.data = data;
  rec.resp = resp;
  rec.zero_delay = (u_axil.max_delay == 0);
  read_log.push_back(rec);
endtask

function automatic bit is_unmapped(input logic [15:0] addr);
  foreach (unmapped[i]) if (unmapped[i] == addr) return 1'b1;
  return 1'b0;
endfunction

int same_cycle_flop = 0;
int same_cycle_window = 0;

task automatic check_axil_logs();
  logic [31:0] port_enable;
  port_enable = 0;

  // Writes in execution order: responses and latency
  foreach (write_log[i]) begin
    logic [1:0] expected;
    int index;
    index = reg_index(write_log[i].addr);
    expected = OKAY;
    if (index < 0) expected = SLVERR;
    else if (write_log[i].addr == A_LCLK_LOAD && port_enable != 0) expected = SLVERR;
    check(write_log[i].resp === expected, $sformatf(
          "write 0x%04h = 0x%08h strobes %b: resp %b, expected %b", write_log[i].addr,
          write_log[i].data, write_log[i].strb, write_log[i].resp, expected));
    check(write_log[i].b >= write_log[i].hs + 2, $sformatf(
          "write 0x%04h: bvalid %0d edges after the later handshake", write_log[i].addr,
          write_log[i].b - write_log[i].hs));
    if (write_log[i].zero_delay && index >= 0 && !reg_window[index])
      check(write_log[i].b == write_log[i].hs + 2, $sformatf(
            "write 0x%04h: response %0d edges after the later handshake, expected 2",
            write_log[i].addr, write_log[i].b - write_log[i].hs));
    if (write_log[i].addr == A_PORT_ENABLE)
      port_enable = written_value(reg_index(A_PORT_ENABLE), port_enable, write_log[i].data,
                                  write_log[i].strb);
  end

  // Reads against the writes that executed before them
  foreach (read_log[i]) begin
    int index;
    logic [31:0] value;
    logic [31:0] other;
    bit either;
    logic [15:0] addr;
    addr = read_log[i].addr;
    index = reg_index(addr);
    if (index < 0) begin
      check(read_log[i].resp === SLVERR && read_log[i].data === 0, $sformatf(
            "read of unmapped 0x%04h: resp %b data 0x%08h", addr, read_log[i].resp,
            read_log[i].data));
      continue;
    end
    check(read_log[i].resp === OKAY, $sformatf("read 0x%04h: resp %b", addr, read_log[i].resp));
    check(read_log[i].r >= read_log[i].ar + 2, $sformatf(
          "read 0x%04h: rvalid %0d edges after ar", addr, read_log[i].r - read_log[i].ar));
    if (read_log[i].zero_delay && !reg_window[index])
      check(read_log[i].r == read_log[i].ar + 2, $sformatf(
            "read 0x%04h: response %0d edges after ar, expected 2", addr,
            read_log[i].r - read_log[i].ar));
    value  = (reg_access[index] == WO) ? 0 : reg_reset[index];
    other  = value;
    either = 1'b0;
    foreach (write_log[j]) begin
      if (write_log[j].addr != addr) continue;
      if (write_log[j].hs == read_log[i].ar) begin
        if (reg_window[index]) same_cycle_window++;
        else same_cycle_flop++;
      end
      if (write_log[j].hs >= read_log[i].ar) break;
      if (!reg_window[index] || write_log[j].b <= read_log[i].ar) begin
        value = written_value(index, value, write_log[j].data, write_log[j].strb);
        other = value;
      end else begin
        other  = written_value(index, value, write_log[j].data, write_log[j].strb);
        either = 1'b1;
        break;
      end
    end
    check(read_log[i].data === value || (either && read_log[i].data === other), $sformatf(
          "read 0x%04h (ar edge %0d): 0x%08h, expected 0x%08h%s", addr, read_log[i].ar,
          read_log[i].data, value, either ? $sformatf(" or 0x%08h", other) : ""));
  end
endtask

task automatic test_axil();
  logic [15:0] pool[] = '{
      A_CTRL, A_CLOCK_ID_LO, 16'h0060, A_IRQ_ENABLE, A_PORT_ENABLE, A_LCLK_LOAD, A_ID,
      16'h00A8, 16'h0120, 16'h0670, 16'h0404, 16'h0064, 16'h0402, A_LCLK_SNAP
  };
  logic [15:0] directed[] = '{A_CLOCK_ID_LO, 16'h00A8, 16'h0404, 16'h0670};
  build_reg_table();
  build_unmapped();
  wait_counters_idle();

  // Both paths at once with random back-pressure on every channel
  for (int phase = 0; phase < 4; phase++) begin
    u_axil.max_delay = phase;
    fork
      for (int n = 0; n < 250; n++)
        logged_write(pool[$urandom_range(pool.size() - 1, 0)], $urandom, 4'($urandom));
      for (int n = 0; n < 250; n++) logged_read(pool[$urandom_range(pool.size() - 2, 0)]);
    join
  end

  // Directed offsets between the read and the later write handshake
  u_axil.max_delay = 0;
  foreach (directed[a]) begin
    for (int offset = -2; offset <= 3; offset++) begin
      fork
        begin
          if (offset < 0) wait_cycles(-offset);
          logged_write(directed[a], $urandom, 4'hF);
        end
        begin
          if (offset > 0) wait_cycles(offset);
          logged_read(directed[a]);
        end
      join
      wait_cycles($urandom_range(3, 0));
    end
  end
  for (int i = 0; i < 8; i++) begin
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned ar_edge;
    longint unsigned r_edge;
    u_axil.read_timed(A_COUNTER + 16'(4 * $urandom_range(NUM_COUNTERS - 1, 0)), data, resp, ar_edge,
                      r_edge);
    check(r_edge == ar_edge + 5, $sformatf(
          "counter read answered %0d edges after ar, expected 5", r_edge - ar_edge));
  end

  check_axil_logs();
  check(same_cycle_flop > 0, "no read met a flop-register write in the same cycle");
  check(same_cycle_window > 0, "no read met a port-domain write in the same cycle");
  $display("axil: %0d writes, %0d reads, same-cycle cases %0d flop, %0d window", write_log.size(),
           read_log.size(), same_cycle_flop, same_cycle_window);
endtask

// LocalClock load and snapshot
real increment_ns;

task automatic snap(output longint unsigned exec, output logic [47:0] sec,
                    output logic [29:0] ns);
  logic [1:0] resp;
  logic [31:0] lo;
  logic [31:0] hi;
  logic [31:0] nsv;
  longint unsigned aw_edge;
  longint unsigned w_edge;
  longint unsigned b_edge;
  u_axil.write_timed(A_LCLK_SNAP, 32'h1, 4'h1, resp, aw_edge, w_edge, b_edge);
  check(resp === OKAY, "LCLK_SNAP write refused");
  exec = ((aw_edge > w_edge) ? aw_edge : w_edge) + 1;
  reg_read(A_LCLK_SEC_LO, lo);
  reg_read(A_LCLK_SEC_HI, hi);
  reg_read(A_LCLK_NS, nsv);
  check(hi[31:16] == 0 && nsv[31:30] == 0, "reserved bits of the snapshot are set");
  check(nsv[29:0] < 30'd1_000_000_000, $sformatf("snapshot ns %0d out of range", nsv));
  sec = {hi[15:0], lo};
  ns  = nsv[29:0];
endtask

function automatic real elapsed_ns(input logic [47:0] sec0, input logic [29:0] ns0,
                                   input logic [47:0] sec1, input logic [29:0] ns1);
  return real'(longint'(sec1 - sec0)) * 1.0e9 + real'(longint'(ns1)) - real'(longint'(ns0));
endfunction

function automatic real abs_real(input real value);
  return (value < 0) ? -value : value;
endfunction

task automatic load_time(input logic [47:0] sec, input logic [29:0] ns, input logic [1:0] expect_resp,
                         output longint unsigned exec);
  logic [1:0] resp;
  longint unsigned aw_edge;
  longint unsigned w_edge;
  longint unsigned b_edge;
  reg_write(A_LCLK_LOAD_SEC_LO, sec[31:0]);
  reg_write(A_LCLK_LOAD_SEC_HI, {16'd0, sec[47:32]});
  reg_write(A_LCLK_LOAD_NS, {2'd0, ns});
  u_axil.write_timed(A_LCLK_LOAD, 32'h1, 4'hF, resp, aw_edge, w_edge, b_edge);
  check(resp === expect_resp, $sformatf("LCLK_LOAD: resp %b, expected %b", resp, expect_resp));
  exec = ((aw_edge > w_edge) ? aw_edge : w_edge) + 1;
endtask

task automatic test_lclk();
  longint unsigned load_exec;
  longint unsigned exec0;
  longint unsigned exec1;
  logic [47:0] sec0;
  logic [47:0] sec1;
  logic [29:0] ns0;
  logic [29:0] ns1;
  logic [1:0] resp;
  logic [31:0] data;
  real expected;
  real seen;
  logic [23:0] increments[] = '{24'h0002_38E4, 24'h0005_0000, 24'h0012_3456, 24'h0000_8000};
  wait_counters_idle();
  increment_ns = real'(24'h0002_38E4) / 65536.0;

  // Load while every port is disabled, then cross a second
  load_time(48'h0001_0000_0005, 30'd999_998_000, OKAY, load_exec);
  snap(exec0, sec0, ns0);
  expected = real'(exec0 - load_exec) * increment_ns;
  seen = elapsed_ns(48'h0001_0000_0005, 30'd999_998_000, sec0, ns0);
  check(abs_real(seen - expected) <= 4 * increment_ns + 1, $sformatf(
        "snapshot %0d cycles after the load: %.1f ns on, expected %.1f", exec0 - load_exec, seen,
        expected));
  wait_cycles(1200);
  snap(exec1, sec1, ns1);
  check(sec1 == 48'h0001_0000_0006, $sformatf("seconds %h after the rollover", sec1));
  seen = elapsed_ns(sec0, ns0, sec1, ns1);
  expected = real'(exec1 - exec0) * increment_ns;
  check(abs_real(seen - expected) <= 1.0, $sformatf(
        "snapshots %0d cycles apart: %.1f ns, expected %.1f", exec1 - exec0, seen, expected));

  // Programmed increments
  foreach (increments[i]) begin
    reg_write(A_LCLK_INCREMENT, {8'd0, increments[i]});
    increment_ns = real'(increments[i]) / 65536.0;
    wait_cycles(4);
    snap(exec0, sec0, ns0);
    wait_cycles($urandom_range(3000, 200));
    snap(exec1, sec1, ns1);
    seen = elapsed_ns(sec0, ns0, sec1, ns1);
    expected = real'(exec1 - exec0) * increment_ns;
    check(abs_real(seen - expected) <= 1.0, $sformatf(
          "increment 0x%06h: %.1f ns in %0d cycles, expected %.1f", increments[i], seen,
          exec1 - exec0, expected));
  end

  // Refused while a port is enabled, even with no link
  for (int p = 0; p < NP; p += 3) begin
    reg_write(A_PORT_ENABLE, 32'(1 << p));
    snap(exec0, sec0, ns0);
    load_time(48'h0000_0000_0042, 30'd0, SLVERR, load_exec);
    snap(exec1, sec1, ns1);
    seen = elapsed_ns(sec0, ns0, sec1, ns1);
    expected = real'(exec1 - exec0) * increment_ns;
    check(abs_real(seen - expected) <= 1.0, $sformatf(
          "LCLK_LOAD with port %0d enabled moved the clock: %.1f ns, expected %.1f", p, seen,
          expected));
  end
  reg_write(A_PORT_ENABLE, 32'h0);

  // The command needs wstrb[0] and data bit 0
  snap(exec0, sec0, ns0);
  u_axil.write(A_LCLK_LOAD, 32'h1, 4'hE, resp);
  check(resp === OKAY, "LCLK_LOAD with wstrb[0] low refused");
  u_axil.write(A_LCLK_LOAD, 32'hFFFF_FFFE, 4'hF, resp);
  check(resp === OKAY, "LCLK_LOAD with bit 0 low refused");
  snap(exec1, sec1, ns1);
  seen = elapsed_ns(sec0, ns0, sec1, ns1);
  expected = real'(exec1 - exec0) * increment_ns;
  check(abs_real(seen - expected) <= 1.0, "LCLK_LOAD without its command bit loaded the clock");
  load_time(48'h0000_0000_0042, 30'd12345, OKAY, load_exec);
  snap(exec1, sec1, ns1);
  seen = elapsed_ns(48'h0000_0000_0042, 30'd12345, sec1, ns1);
  expected = real'(exec1 - load_exec) * increment_ns;
  check(abs_real(seen - expected) <= 4 * increment_ns + 1, $sformatf(
        "load with every port disabled: %.1f ns after the load, expected %.1f", seen, expected));

  // LCLK_SNAP and a read of the snapshot in one cycle
  begin
    int same = 0;
    int later = 0;
    u_axil.max_delay = 0;
    for (int n = 0; n < 6; n++) begin
      logic [31:0] previous;
      logic [31:0] read_value;
      logic [31:0] next_value;
      logic [1:0] write_resp;
      logic [1:0] read_resp;
      longint unsigned aw_edge;
      longint unsigned w_edge;
      longint unsigned b_edge;
      longint unsigned ar_edge;
      longint unsigned r_edge;
      longint unsigned hs;
      reg_read(A_LCLK_NS, previous);
      wait_cycles(4);
      fork
        u_axil.write_timed(A_LCLK_SNAP, 32'h1, 4'hF, write_resp, aw_edge, w_edge, b_edge);
        begin
          if (n >= 3) wait_cycles(n - 2);
          u_axil.read_timed(A_LCLK_NS, read_value, read_resp, ar_edge, r_edge);
        end
      join
      check(write_resp === OKAY && read_resp === OKAY, $sformatf(
            "LCLK_SNAP against a read of LCLK_NS: write resp %b, read resp %b", write_resp,
            read_resp));
      hs = (aw_edge > w_edge) ? aw_edge : w_edge;
      reg_read(A_LCLK_NS, next_value);
      check(next_value != previous, "LCLK_SNAP did not take a new snapshot");
      if (ar_edge <= hs) begin
        if (ar_edge == hs) same++;
        check(read_value == previous, $sformatf(
              "LCLK_NS read with ar %0d edges before the LCLK_SNAP handshake returned 0x%08h, expected the previous 0x%08h",
              hs - ar_edge, read_value, previous));
      end else begin
        later++;
        check(read_value == next_value, $sformatf(
              "LCLK_NS read with ar %0d edges after the LCLK_SNAP handshake returned 0x%08h, expected 0x%08h",
              ar_edge - hs, read_value, next_value));
      end
    end
    check(same > 0, "no LCLK_NS read met LCLK_SNAP in the same cycle");
    check(later > 0, "no LCLK_NS read came after LCLK_SNAP");
    $display("lclk: %0d LCLK_NS reads in the LCLK_SNAP cycle, %0d later", same, later);
  end
endtask

// Port bring-up and frame bookkeeping
int log_type[NP][512];
int log_seq[NP][512];
int log_length[NP][512];
int log_beats[NP][512];
bit log_header_ok[NP][512];
logic [7:0] log_tag[NP][512];
logic [63:0] log_corr[NP][512];

for (genvar p = 0; p < NP; p++) begin : g_log
  initial begin
    int seen;
    seen = 0;
    forever begin
      @(posedge clk);
      if (sink_frames[p] == seen) continue;
      seen = sink_frames[p];
      if (seen > 512) continue;
      log_type[p][seen-1] = sink_frame[p][14][3:0];
      log_seq[p][seen-1] = {sink_frame[p][44], sink_frame[p][45]};
      log_length[p][seen-1] = sink_length[p];
      log_beats[p][seen-1] = sink_beats[p];
      log_tag[p][seen-1] = sink_tag[p];
      for (int b = 0; b < 8; b++) log_corr[p][seen-1][63-8*b-:8] = sink_frame[p][22+b];
      log_header_ok[p][seen-1] =
          {sink_frame[p][0], sink_frame[p][1], sink_frame[p][2], sink_frame[p][3],
           sink_frame[p][4], sink_frame[p][5]} == GPTP_DA &&
          {sink_frame[p][6], sink_frame[p][7], sink_frame[p][8], sink_frame[p][9],
           sink_frame[p][10], sink_frame[p][11]} == OWN_MAC_BASE + 48'(p) &&
          {sink_frame[p][12], sink_frame[p][13]} == GPTP_ETHERTYPE &&
          {sink_frame[p][42], sink_frame[p][43]} == 16'(p + 1);
    end
  end
end

task automatic bring_up(input logic [NP-1:0] mask);
  logic [31:0] data;
  int polls = 0;
  reg_write(A_CLOCK_ID_LO, OWN_CLOCK_ID[31:0]);
  reg_write(A_CLOCK_ID_HI, OWN_CLOCK_ID[63:32]);
  reg_write(A_MAC_BASE_LO, OWN_MAC_BASE[31:0]);
  reg_write(A_MAC_BASE_HI, {16'd0, OWN_MAC_BASE[47:32]});
  reg_write(A_PORT_ENABLE, 32'(mask));
  link_up = mask;
  do begin
    reg_read(A_PORT_UP, data);
    polls++;
  end while (data != 32'(mask) && polls < 100);
  check(data == 32'(mask), $sformatf("PORT_UP 0x%03h after bring-up, expected 0x%03h", data, mask));
endtask

task automatic send_pdelay_req(input int p, input logic [15:0] seq, input int pad_to,
                               input bit wait_done);
  build_ptp(p, MSG_PDELAY_REQ, SDO_CMLDS, 8'd0, 54, seq, 16'h0000, pad_to);
  rx_send(p, 1'b0, -1, wait_done);
endtask

task automatic wait_sink(input int p, input int count, input int timeout);
  int waited = 0;
  while (sink_frames[p] < count && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  check(sink_frames[p] >= count, $sformatf(
        "port %0d: %0d stream frames, expected %0d", p, sink_frames[p], count));
endtask

// Check a logged frame as a Pdelay response of the given type and sequenceId
task automatic check_answer(input int p, input int index, input int msg_type, input int seq);
  check(log_type[p][index] == msg_type && log_seq[p][index] == seq, $sformatf(
        "port %0d frame %0d: type %h seq %0d, expected type %h seq %0d", p, index,
        log_type[p][index], log_seq[p][index], msg_type, seq));
  check(log_header_ok[p][index], $sformatf("port %0d frame %0d: Ethernet header wrong", p, index));
  check(log_length[p][index] == 68 && log_beats[p][index] == 9, $sformatf(
        "port %0d frame %0d: %0d bytes in %0d beats, expected 68 in 9", p, index,
        log_length[p][index], log_beats[p][index]));
  check(log_tag[p][index][7:5] == ((msg_type == 3) ? 3 : 4) && log_tag[p][index][4:3] == 0,
        $sformatf("port %0d frame %0d: tag %h", p, index, log_tag[p][index]));
endtask

task automatic expect_counters(input int p, input int expected[24], input string when);
  logic [31:0] value;
  for (int i = 0; i < 24; i++) begin
    if (expected[i] < 0) continue;
    counter_read(24 * p + i, value);
    check(value == 32'(expected[i]), $sformatf(
          "%s: port %0d counter %0d (kind %0d slot %0d) is %0d, expected %0d", when, p,
          24 * p + i, i / 8, i % 8, value, expected[i]));
  end
endtask

task automatic test_counters();
  logic [31:0] value;
  int expected[24];
  wait_counters_idle();
  bring_up('1);
  reg_write(A_CNT_CTRL, 32'h1);
  wait_counters_idle();

  // One Pdelay_Req per port, answered with Pdelay_Resp and its follow-up
  for (int p = 0; p < NP; p++) send_pdelay_req(p, 16'(16'h100 + p), 60, 1'b0);
  for (int p = 0; p < NP; p++) begin
    wait_sink(p, 2, 20000);
    check_answer(p, 0, 3, 16'h100 + p);
    check_answer(p, 1, 4'hA, 16'h100 + p);
  end

  // Discards with their reason in LAST_DISCARD; a foreign frame is never counted
  for (int p = 0; p < NP; p++) begin
    build_ptp(p, MSG_SYNC, SDO_GPTP, 8'd0, 44, 16'd7, 16'h0208, 60);
    rx_send(p, 1'b1, -1, 1'b1);
    wait_cycles(300);
    reg_expect(A_LAST_DISCARD, 32'((p << 12) | (0 << 8) | 1), "LAST_DISCARD after a bad FCS");
    build_ptp(p, MSG_DELAY_REQ, SDO_GPTP, 8'd0, 44, 16'd8, 16'h0000, 60);
    rx_send(p, 1'b0, -1, 1'b1);
    wait_cycles(300);
    reg_expect(A_LAST_DISCARD, 32'((p << 12) | (1 << 8) | 6), "LAST_DISCARD after a Delay_Req");
    build_other(p, 200);
    rx_send(p, 1'b0, -1, 1'b1);
  end
  wait_cycles(500);

  foreach (expected[i]) expected[i] = 0;
  expected[2] = 1;
  expected[8+3] = 1;
  expected[8+4] = 1;
  expected[16+0] = 1;
  expected[16+7] = 1;
  for (int p = 0; p < NP; p++) expect_counters(p, expected, "after traffic");
  for (int i = 240; i < NUM_COUNTERS; i++) begin
    counter_read(i, value);
    check(value == 0, $sformatf("fallback or block counter %0d is %0d", i, value));
  end

  // COUNTER_CLR returns the count and clears it
  for (int p = 0; p < NP; p++) begin
    reg_read(A_COUNTER_CLR + 16'(4 * (24 * p + 2)), value);
    check(value == 1, $sformatf("COUNTER_CLR of port %0d Pdelay_Req read %0d", p, value));
    counter_read(24 * p + 2, value);
    check(value == 0, $sformatf("port %0d Pdelay_Req count %0d after COUNTER_CLR", p, value));
    reg_read(A_COUNTER_CLR + 16'(4 * (24 * p + 2)), value);
    check(value == 0, $sformatf("second COUNTER_CLR of port %0d read %0d", p, value));
  end

  // A second request per port adds to the remaining counts
  for (int p = 0; p < NP; p++) send_pdelay_req(p, 16'(16'h200 + p), 60, 1'b0);
  for (int p = 0; p < NP; p++) wait_sink(p, 4, 20000);
  wait_cycles(500);
  expected[2] = 1;
  expected[8+3] = 2;
  expected[8+4] = 2;
  for (int p = 0; p < NP; p++) expect_counters(p, expected, "after a second request");

  // CNT_CTRL.CLEAR zeroes everything
  reg_write(A_CNT_CTRL, 32'h1);
  wait_counters_idle();
  foreach (expected[i]) expected[i] = 0;
  for (int p = 0; p < NP; p++) expect_counters(p, expected, "after CNT_CTRL.CLEAR");
  reg_expect(A_LAST_DISCARD, 32'((9 << 12) | (1 << 8) | 6), "LAST_DISCARD kept by the clear");
endtask

// Background traffic on the ports picked by traffic_port
bit traffic_on = 1'b0;
bit traffic_port[NP];
int traffic_requests[NP];
bit marking_allowed[NP];

for (genvar p = 0; p < NP; p++) begin : g_marking
  initial begin
    forever begin
      @(mon_frames[p]);
      if (!marking_allowed[p] && mon_marked[p] != 0)
        $error("port %0d: a frame left marked bad (%0d bytes) with the shim out of reset", p,
               mon_marked[p]);
    end
  end
end

task automatic port_traffic(input int p);
  int seq = 16'h4000;
  while (traffic_on) begin
    send_pdelay_req(p, 16'(seq), 60, 1'b1);
    traffic_requests[p]++;
    seq++;
    fork
      begin
        build_other(p, $urandom_range(1000, 64));
        rx_send(p, 1'b0, -1, 1'b1);
      end
      begin
        build_other(p, $urandom_range(1000, 64));
        tx_send(p, -1, 1'b1);
      end
    join
    #($urandom_range(9000, 6000));
  end
endtask

// One process per port from a generate loop, not forked in a loop by the
// test. Verilator gave the forked copies of a task that waits or forks again
// one shared argument, which sent every port's traffic to the last port.
for (genvar p = 0; p < NP; p++) begin : g_traffic
  initial begin
    forever begin
      wait (traffic_on && traffic_port[p]);
      port_traffic(p);
    end
  end
end

// Core reset in mid-traffic
task automatic test_reset_core();
  logic [31:0] data;
  logic [1:0] resp;
  longint unsigned release_edge;
  int held_port;
  build_reg_table();
  wait_counters_idle();
  bring_up('1);
  for (int p = 0; p < NP; p++) begin
    marking_allowed[p] = 1'b0;
    forward[p] = 1'b0;
  end

  // A frame offered to a MAC that holds tready low
  held_port = $urandom_range(NP - 1, 0);
  sink_hold[held_port] = 1'b1;
  send_pdelay_req(held_port, 16'h0777, 60, 1'b1);
  wait (m_axis_tvalid[held_port]);

  // Traffic on every port and on the register bus
  foreach (traffic_port[p]) traffic_port[p] = 1'b1;
  traffic_on = 1'b1;
  u_axil.max_delay = 3;
  fork
    while (traffic_on) u_axil.write(A_CLOCK_ID_LO, $urandom, 4'($urandom), resp);
    while (traffic_on) u_axil.read(A_ID, data, resp);
  join_none
  #($urandom_range(30000, 15000));

  // Reset with traffic in flight; no new frame starts
  traffic_on = 1'b0;
  core_reset(40);
  release_edge = u_axil.edge_count;
  link_up = '1;

  // First access presented in the first cycle after the reset
  u_axil.max_delay = 0;
  begin
    logic [1:0] write_resp;
    longint unsigned aw_edge;
    longint unsigned w_edge;
    longint unsigned b_edge;
    longint unsigned ar_edge;
    longint unsigned r_edge;
    fork
      u_axil.read_timed(A_ID, data, resp, ar_edge, r_edge);
      u_axil.write_timed(A_CLOCK_ID_HI, 32'hA5A5_0F0F, 4'hF, write_resp, aw_edge, w_edge, b_edge);
    join
    check(write_resp === OKAY, $sformatf("first write after the core reset: resp %b", write_resp));
    check(aw_edge >= release_edge + 4 && w_edge >= release_edge + 4, $sformatf(
          "first write accepted at edges %0d (aw) and %0d (w) after the core reset, expected 4 or later",
          aw_edge - release_edge, w_edge - release_edge));
    check(resp === OKAY && data === 32'h5743_4750, $sformatf(
          "first read after the core reset: resp %b data 0x%08h", resp, data));
    check(ar_edge == release_edge + 4, $sformatf(
          "first read accepted at edge %0d after the core reset, expected 4", ar_edge - release_edge));
  end
  reg_model[reg_index(A_CLOCK_ID_HI)] = 32'hA5A5_0F0F;

  // Everything back at its reset value once the line traffic has drained
  for (int p = 0; p < NP; p++) wait (rx_served[p] == rx_request[p] && tx_served[p] == tx_request[p]);
  wait_cycles(600);
  wait_counters_idle();
  u_axil.max_delay = 2;
  sweep_registers("after the core reset");
  for (int p = 0; p < NP; p++) begin
    int zero[24];
    foreach (zero[i]) zero[i] = 0;
    expect_counters(p, zero, "after the core reset");
  end
  check(irq === 1'b0, "irq high after the core reset");

  // The held port starts a fresh frame once it is configured again
  sink_hold[held_port] = 1'b0;
  for (int p = 0; p < NP; p++) forward[p] = 1'b1;
  begin
    int previous;
    previous = sink_frames[held_port];
    bring_up('1);
    send_pdelay_req(held_port, 16'h0778, 60, 1'b1);
    wait_sink(held_port, previous + 2, 20000);
    check_answer(held_port, previous, 3, 16'h0778);
    check_answer(held_port, previous + 1, 4'hA, 16'h0778);
  end
endtask

// Reset of one port half: kind 0 GMII rx, 1 GMII tx, 2 XGMII rx, 3 XGMII tx
function automatic int port_reset_kind(input string test);
  case (test)
    "reset_gmii_rx": return 0;
    "reset_gmii_tx": return 1;
    "reset_xgmii_rx": return 2;
    default: return 3;
  endcase
endfunction

int target_kind;
int target_port;
logic target_clk;

assign target_clk = (target_kind == 0) ? gmii_rx_clk[target_port[2:0]] :
                    (target_kind == 1) ? gmii_tx_clk[target_port[2:0]] :
                    (target_kind == 2) ? xgmii_rx_clk[target_port[0]] : xgmii_tx_clk[target_port[0]];

task automatic set_target_reset(input logic value);
  case (target_kind)
    0: gmii_rx_rst_n[target_port] = value;
    1: gmii_tx_rst_n[target_port] = value;
    2: xgmii_rx_rst_n[target_port-NG] = value;
    default: xgmii_tx_rst_n[target_port-NG] = value;
  endcase
endtask

task automatic test_reset_port(input int kind);
  logic [31:0] data;
  logic [31:0] pattern;
  int t;
  int frames_before;
  int rx_before;
  int tx_resp_before;
  int tx_fup_before;
  bit receive;
  bit xgmii;
  int lanes;
  int first_frame;
  int long_frame;
  bit answered_first;
  int expected[24];
  realtime release_time;
  int first_edge;

  receive = (kind == 0 || kind == 2);
  xgmii = (kind >= 2);
  lanes = xgmii ? 8 : 1;
  t = xgmii ? NG + $urandom_range(NX - 1, 0) : $urandom_range(NG - 1, 0);
  target_kind = kind;
  target_port = t;
  $display("reset of the %s half of port %0d", receive ? "receive" : "transmit", t);
  build_reg_table();
  wait_counters_idle();
  bring_up('1);
  pattern = $urandom;
  reg_write(16'h0100 + 16'(32 * t), pattern);

  // Two exchanges before the reset
  send_pdelay_req(t, 16'd1, 60, 1'b1);
  wait_sink(t, 2, 20000);
  send_pdelay_req(t, 16'd2, 60, 1'b1);
  wait_sink(t, 4, 20000);
  wait_cycles(400);

  // Traffic on the other ports
  foreach (traffic_port[p]) begin
    traffic_requests[p] = 0;
    traffic_port[p] = (p != t);
  end
  traffic_on = 1'b1;

  // A stream frame held by the MAC
  if (!receive) forward[t] = 1'b0;
  sink_hold[t] = 1'b1;
  frames_before = sink_frames[t];
  send_pdelay_req(t, 16'd3, 60, 1'b1);
  wait (m_axis_tvalid[t]);
  wait_cycles(30);

  // A long frame in progress when the reset asserts
  marking_allowed[t] = !receive;
  if (receive) send_pdelay_req(t, 16'd4, 400, 1'b0);
  else begin
    build_other(t, 600);
    tx_send(t, -1, 1'b0);
  end
  long_frame = mon_frames[t];
  repeat (xgmii ? 30 : 200) @(posedge target_clk);
  #0.5 set_target_reset(1'b0);
  $display("port %0d half reset at %0t", t, $realtime);
  wait_cycles(40);

  // While in reset: the port is down, the others are not, settings are kept
  for (int n = 0; n < 4; n++) begin
    reg_read(A_PORT_UP, data);
    check(data == (32'h3FF & ~(32'h1 << t)), $sformatf(
          "PORT_UP 0x%03h with port %0d half in reset", data, t));
    wait_cycles($urandom_range(200, 20));
  end
  reg_expect(16'h0100 + 16'(32 * t), pattern, "INGRESS_LATENCY of the port in reset");
  counter_read(24 * t + 2, data);
  rx_before = data;
  check(rx_before == 3, $sformatf("Pdelay_Req count %0d before the reset, expected 3", data));
  counter_read(24 * t + 8 + 3, data);
  tx_resp_before = data;
  check(tx_resp_before == 2, $sformatf("Pdelay_Resp sent count %0d, expected 2", data));
  counter_read(24 * t + 8 + 4, data);
  tx_fup_before = data;

  // The frame in progress is marked from the reset to its end
  if (!receive) begin
    wait (tx_served[t] == tx_request[t]);
    wait_cycles(20);
    check(mon_frames[t] == long_frame + 1, "the frame in progress never left the shim");
    check(mon_marked[t] > 0 && mon_marked_to_end[t], $sformatf(
          "frame in progress at the reset: %0d bytes marked, marked to its end %0d",
          mon_marked[t], mon_marked_to_end[t]));
    check(mon_marked[t] <= mon_wire_bytes[t] - lanes * ((xgmii ? 30 : 200) - 4), $sformatf(
          "frame in progress at the reset: %0d of %0d bytes marked, bytes before the reset too",
          mon_marked[t], mon_wire_bytes[t]));
  end

  // The held frame runs to tlast with the port down
  sink_hold[t] = 1'b0;
  wait_sink(t, frames_before + 1, 2000);
  check_answer(t, frames_before, 3, 3);

  // A whole frame inside the reset
  if (receive) send_pdelay_req(t, 16'd5, 60, 1'b1);
  else begin
    build_other(t, 100);
    tx_send(t, -1, 1'b1);
  end
  wait_cycles(200);
  if (!receive) begin
    // An XGMII frame keeps its start, preamble and SFD (eight lanes) unmarked
    check(mon_marked[t] == mon_wire_bytes[t] - (xgmii ? 8 : 0), $sformatf(
          "frame inside the reset: %0d of %0d bytes marked", mon_marked[t], mon_wire_bytes[t]));
  end

  // Release, with a frame starting in the first cycle after
  @(negedge target_clk);
  set_target_reset(1'b1);
  release_time = $realtime;
  first_frame = mon_frames[t];
  if (receive) send_pdelay_req(t, 16'd6, 60, 1'b0);
  else begin
    build_other(t, 120);
    tx_send(t, -1, 1'b0);
  end
  wait_cycles(2000);
  if (receive) begin
    // Edge after the release at which the SFD (GMII) or first address byte
    // (XGMII) was sampled
    real period;
    period = xgmii ? 6.4 : 8.0;
    first_edge = int'((rx_sfd[t] - release_time - period / 2) / period) + 1;
    $display("first frame after the release sampled at edge %0d", first_edge);
  end
  if (!receive) begin
    check(mon_frames[t] == first_frame + 1, "the first frame after the reset did not pass");
    check(mon_marked[t] == 0 || mon_marked[t] == mon_wire_bytes[t] - (xgmii ? 8 : 0), $sformatf(
          "frame in the first cycle after the reset: %0d of %0d bytes marked", mon_marked[t],
          mon_wire_bytes[t]));
    if (mon_marked[t] != 0) $display("note: the first frame after the reset left marked bad");
    marking_allowed[t] = 1'b0;
    build_other(t, 80);
    tx_send(t, -1, 1'b1);
    wait_cycles(50);
    check(mon_marked[t] == 0, "the second frame after the reset left marked bad");
    forward[t] = 1'b1;
  end

  // The port comes back and answers again, frame by frame
  begin
    int polls = 0;
    do begin
      reg_read(A_PORT_UP, data);
      polls++;
    end while (data != 32'h3FF && polls < 100);
    check(data == 32'h3FF, $sformatf("PORT_UP 0x%03h after the reset", data));
  end
  answered_first = 1'b0;
  for (int i = frames_before + 1; i < sink_frames[t]; i++)
    if (log_type[t][i] == 3 && log_seq[t][i] == 6) answered_first = 1'b1;
  frames_before = sink_frames[t];
  send_pdelay_req(t, 16'd7, 60, 1'b1);
  wait_sink(t, frames_before + 2, 20000);
  check_answer(t, frames_before, 3, 7);
  check_answer(t, frames_before + 1, 4'hA, 7);

  // Stop the other ports and compare every count
  traffic_on = 1'b0;
  for (int p = 0; p < NP; p++) wait (rx_served[p] == rx_request[p] && tx_served[p] == tx_request[p]);
  #12000;
  wait_cycles(1000);
  for (int p = 0; p < NP; p++) begin
    if (p == t) continue;
    check(traffic_requests[p] > 0, $sformatf("port %0d carried no traffic", p));
    foreach (expected[i]) expected[i] = 0;
    expected[2] = traffic_requests[p];
    expected[8+3] = traffic_requests[p];
    expected[8+4] = traffic_requests[p];
    expect_counters(p, expected, "port not in reset");
  end
  foreach (expected[i]) expected[i] = 0;
  if (receive) begin
    // The long frame and the one inside the reset are lost; the first frame
    // after the release is either taken or dropped as link down, exactly once
    expected[2] = 4 + answered_first;
    expected[8+3] = 4 + answered_first;
    expected[8+4] = 3 + answered_first;
    expected[16+7] = -1;
    expect_counters(t, expected, "port whose receive half was reset");
    counter_read(24 * t + 16 + 7, data);
    if (first_edge <= 6)
      check(!answered_first, $sformatf(
            "frame with its start sampled at edge %0d after the receive reset was taken", first_edge));
    else
      check(answered_first || data >= 1, $sformatf(
            "frame with its start sampled at edge %0d after the receive reset was lost", first_edge));
  end else begin
    expected[2] = 4;
    expected[8+3] = 4;
    expected[8+4] = 3;
    expect_counters(t, expected, "port whose transmit half was reset");
  end
endtask

// PORT_UP against link_up and PORT_ENABLE
task automatic test_link();
  logic [31:0] data;
  int old_seen = 0;
  int new_seen = 0;
  wait_counters_idle();
  reg_write(A_CLOCK_ID_LO, OWN_CLOCK_ID[31:0]);
  reg_write(A_MAC_BASE_LO, OWN_MAC_BASE[31:0]);

  for (int n = 0; n < 24; n++) begin
    logic [NP-1:0] enable;
    logic [NP-1:0] link;
    enable = NP'($urandom);
    link   = NP'($urandom);
    if (n == 0) enable = '1;
    reg_write(A_PORT_ENABLE, 32'(enable));
    link_up = link;
    wait_cycles(8);
    reg_expect(A_PORT_UP, 32'(enable & link), "PORT_UP");
    reg_expect(A_AS_CAPABLE, 32'h0, "AS_CAPABLE with no peer");
  end

  // Roles stay disabled while no port is asCapable
  reg_write(A_PORT_ENABLE, 32'h3FF);
  link_up = '1;
  reg_write(A_DOMAIN_ENABLE, 32'hF);
  reg_write(A_EXT_PORT_CFG, 32'hF);
  for (int p = 0; p < NP; p++)
    for (int d = 0; d < ND; d++) reg_write(A_WINDOW + 16'(16 * (4 * p + d)), 32'(1 + (p + d) % 3));
  wait_cycles(10);
  for (int d = 0; d < ND; d++) reg_expect(A_ROLE + 16'(4 * d), 32'h0, "ROLE without asCapable");
  reg_expect(A_IRQ_STATUS, 32'h0, "IRQ_STATUS with no role change");

  // Timing: reads executing up to two cycles after the change see the old
  // level, those six or more after see the new one
  u_axil.max_delay = 0;
  for (int n = 0; n < 40; n++) begin
    int p;
    logic old_level;
    longint unsigned change_edge;
    p = $urandom_range(NP - 1, 0);
    old_level = link_up[p];
    @(posedge clk);
    #0.4 link_up[p] = !old_level;
    change_edge = u_axil.edge_count;
    wait_cycles(n % 4);
    for (int k = 0; k < 4; k++) begin
      logic [1:0] resp;
      longint unsigned ar_edge;
      longint unsigned r_edge;
      longint unsigned delta;
      u_axil.read_timed(A_PORT_UP, data, resp, ar_edge, r_edge);
      check(resp === OKAY, $sformatf("read of PORT_UP: resp %b", resp));
      delta = ar_edge - change_edge;
      if (delta <= 2) begin
        old_seen++;
        check(data[p] == old_level, $sformatf(
              "PORT_UP[%0d] changed %0d cycles after link_up", p, delta));
      end else if (delta >= 6) begin
        new_seen++;
        check(data[p] == !old_level, $sformatf(
              "PORT_UP[%0d] still old %0d cycles after link_up", p, delta));
      end
    end
  end
  check(old_seen > 0 && new_seen > 0, "PORT_UP timing cases not reached");
  link_up = '1;

  // Port halves in reset take the port down
  for (int p = 0; p < NP; p++) begin
    for (int half = 0; half < 2; half++) begin
      if (p < NG) begin
        if (half == 0) gmii_rx_rst_n[p] = 1'b0;
        else gmii_tx_rst_n[p] = 1'b0;
      end else begin
        if (half == 0) xgmii_rx_rst_n[p-NG] = 1'b0;
        else xgmii_tx_rst_n[p-NG] = 1'b0;
      end
      wait_cycles(30);
      reg_expect(A_PORT_UP, 32'h3FF & ~(32'h1 << p), "PORT_UP with a port half in reset");
      release_port_resets();
      wait_cycles(60);
      reg_expect(A_PORT_UP, 32'h3FF, "PORT_UP after a port half reset");
    end
  end
  for (int d = 0; d < ND; d++) reg_expect(A_ROLE + 16'(4 * d), 32'h0, "ROLE without asCapable");
endtask

// Pdelay peer: answers every Pdelay_Req that leaves port p's shim. peer_mode 1 stays
// silent, 2 sends the response twice and 3 sends no follow-up.
bit peer_on[NP];
int peer_mode[NP];
real peer_scale;

function automatic logic [79:0] peer_time(input realtime when, input real offset);
  real value;
  longint unsigned total;
  value = when * peer_scale + offset + 5.0e9;
  total = longint'(value);
  return {48'(total / 64'd1_000_000_000), 32'(total % 64'd1_000_000_000)};
endfunction

task automatic pdelay_peer(input int p);
  int seen;
  seen = mon_frames[p];
  while (peer_on[p]) begin
    logic [15:0] seq;
    logic [79:0] requesting;
    logic [79:0] t2;
    logic [79:0] t3;
    realtime t1_time;
    @(mon_frames[p]);
    seen = mon_frames[p];
    if (mon_frame[p][14][3:0] != MSG_PDELAY_REQ || mon_marked[p] != 0) continue;
    seq = {mon_frame[p][44], mon_frame[p][45]};
    for (int i = 0; i < 10; i++) requesting[79-8*i-:8] = mon_frame[p][34+i];
    t1_time = mon_sfd[p];
    t2 = peer_time(t1_time, 0.0);
    #1500;
    if (peer_mode[p] == 1) continue;
    build_ptp(p, MSG_PDELAY_RESP, SDO_CMLDS, 8'd0, 54, seq, 16'h0200, 60);
    put48(48, t2[79:32]);
    put32(54, t2[31:0]);
    put64(58, requesting[79:16]);
    put16(66, requesting[15:0]);
    rx_send(p, 1'b0, -1, 1'b1);
    if (peer_mode[p] == 2) begin
      build_ptp(p, MSG_PDELAY_RESP, SDO_CMLDS, 8'd0, 54, seq, 16'h0200, 60);
      put48(48, t2[79:32]);
      put32(54, t2[31:0]);
      put64(58, requesting[79:16]);
      put16(66, requesting[15:0]);
      rx_send(p, 1'b0, -1, 1'b1);
    end
    if (peer_mode[p] == 3) continue;
    t3 = peer_time(rx_sfd[p], -300.0);
    build_ptp(p, MSG_PDELAY_RESP_FUP, SDO_CMLDS, 8'd0, 54, seq, 16'h0000, 60);
    put48(48, t3[79:32]);
    put32(54, t3[31:0]);
    put64(58, requesting[79:16]);
    put16(66, requesting[15:0]);
    rx_send(p, 1'b0, -1, 1'b1);
  end
endtask

// gPTP-capable Signaling (IEEE 802.1AS-2020 10.6.4.4) from the peer on port p, one message
// per domain number in peer_domains every 2^-12 s of peer time
logic [3:0] peer_domains = 4'b0000;
localparam int PEER_LOG_SIGNALING_INTERVAL = -12;

function automatic real peer_signaling_period();
  return 1.0e9 * (2.0 ** PEER_LOG_SIGNALING_INTERVAL) / peer_scale;
endfunction

task automatic signaling_peer(input int p);
  logic [15:0] seq = 16'd0;
  while (peer_on[p]) begin
    for (int d = 0; d < ND; d++) begin
      if (!peer_domains[d]) continue;
      build_ptp(p, MSG_SIGNALING, SDO_GPTP, 8'(d), 60, seq, 16'h0000, 60);
      put64(48, '1);
      put16(56, 16'hFFFF);
      put16(58, 16'h8000);
      put16(60, 16'd12);
      put16(62, 16'h0080);
      stage[64] = 8'hC2;
      put16(65, 16'h0000);
      stage[67] = 8'h04;
      stage[68] = 8'(PEER_LOG_SIGNALING_INTERVAL);
      rx_send(p, 1'b0, -1, 1'b0);
    end
    seq++;
    #(peer_signaling_period());
  end
endtask

// One responder process per port, for the reason given at g_traffic
for (genvar p = 0; p < NP; p++) begin : g_peer
  initial begin
    forever begin
      wait (peer_on[p]);
      pdelay_peer(p);
    end
  end
  initial begin
    forever begin
      wait (peer_on[p]);
      signaling_peer(p);
    end
  end
end

task automatic wait_as_capable(input logic [NP-1:0] mask, input int timeout_us);
  logic [31:0] data;
  realtime start;
  start = $realtime;
  do begin
    reg_read(A_AS_CAPABLE, data);
    wait_cycles(200);
  end while (data != 32'(mask) && $realtime - start < timeout_us * 1000.0);
  check(data == 32'(mask), $sformatf("AS_CAPABLE 0x%03h, expected 0x%03h", data, mask));
endtask

// A port is capable in domain d when it is asCapable, d is enabled and, for a domain number
// other than 0, the peer sends the gPTP-capable TLV in d. The peers send no Announce, so every
// capable port of a BMCA domain is master.
function automatic logic [31:0] role_word(input int d, input logic [1:0] roles[NP][ND],
                                          input logic [NP-1:0] capable, input logic [3:0] ext,
                                          input logic [3:0] domains);
  logic [31:0] word = 0;
  for (int p = 0; p < NP; p++)
    if (capable[p] && domains[d] && (d == 0 || peer_domains[d]))
      word[2*p+:2] = ext[d] ? roles[p][d] : ROLE_MASTER;
  return word;
endfunction

task automatic expect_roles(input logic [1:0] roles[NP][ND], input logic [NP-1:0] capable,
                            input logic [3:0] ext, input logic [3:0] domains, input string when);
  for (int d = 0; d < ND; d++)
    reg_expect(A_ROLE + 16'(4 * d), role_word(d, roles, capable, ext, domains),
               $sformatf("ROLE_%0d %s", d, when));
endtask

// Measure irq against a change made by the testbench at a known edge
task automatic irq_after(input string what, input int low, input int high,
                         input longint unsigned change_edge);
  int waited = 0;
  while (!irq && waited < 50) begin
    @(posedge clk);
    waited++;
  end
  check(irq === 1'b1, $sformatf("irq not raised after %s", what));
  if (irq) begin
    longint unsigned delta;
    delta = u_axil.edge_count - change_edge;
    check(delta >= low && delta <= high, $sformatf(
          "irq rose %0d cycles after %s, expected %0d to %0d", delta, what, low, high));
  end
endtask

task automatic test_roles();
  logic [31:0] data;
  logic [1:0] roles[NP][ND];
  logic [NP-1:0] capable;
  logic [NP-1:0] ports;
  logic [3:0] ext;
  logic [3:0] domains;
  longint unsigned change_edge;
  wait_counters_idle();

  // Time runs 14 times faster than the simulation, so a 2^-12 s Pdelay
  // interval takes 17 us
  reg_write(A_LCLK_INCREMENT, 32'h0020_0000);
  peer_scale = (real'(32'h0020_0000) / 65536.0) / CLK_PERIOD;
  ports = '0;
  ports[2] = 1'b1;
  ports[NG] = 1'b1;
  for (int p = 0; p < NP; p++) reg_write(16'h0108 + 16'(32 * p), 32'hF4);
  ext = 4'b0011;
  domains = 4'b0111;

  // The peers run domains 0 and 1 only, so domain 2 stays disabled for want of the TLV
  peer_domains = 4'b0011;
  foreach (roles[p, d]) roles[p][d] = 2'($urandom_range(3, 1));
  reg_write(A_EXT_PORT_CFG, 32'(ext));
  reg_write(A_DOMAIN_ENABLE, 32'(domains));
  for (int p = 0; p < NP; p++)
    for (int d = 0; d < ND; d++) reg_write(A_WINDOW + 16'(16 * (4 * p + d)), 32'(roles[p][d]));
  reg_write(A_IRQ_ENABLE, 32'h1 << IRQ_BIT_ROLE);

  foreach (peer_on[p]) peer_on[p] = ports[p];
  bring_up(ports);
  expect_roles(roles, '0, ext, domains, "before asCapable");
  check(irq === 1'b0, "irq high before any role change");

  // asCapable from the peers gives every port its desired role, in domain 1 only once the
  // peer's next gPTP-capable Signaling has arrived
  wait_as_capable(ports, 400);
  capable = ports;
  #(2.5 * peer_signaling_period());
  expect_roles(roles, capable, ext, domains, "with asCapable");
  reg_read(A_IRQ_STATUS, data);
  check(data[IRQ_BIT_ROLE] && data[IRQ_BIT_AS_CAPABLE] && data[IRQ_BIT_NEIGHBOR], $sformatf(
        "IRQ_STATUS 0x%03h after roles took effect", data));
  check(data[IRQ_BIT_GM_CHANGE] == (roles[2][0] == ROLE_SLAVE || roles[NG][0] == ROLE_SLAVE
                                    || roles[2][1] == ROLE_SLAVE || roles[NG][1] == ROLE_SLAVE),
        $sformatf("IRQ_STATUS 0x%03h: grandmaster change cause against the desired slave ports",
                  data));
  check(irq === 1'b1, "irq low with the role cause enabled and set");

  // W1C clears only the written bits; irq follows within a cycle
  reg_write(A_IRQ_STATUS, 32'h1 << IRQ_BIT_ROLE);
  wait_cycles(1);
  check(irq === 1'b0, "irq still high after clearing the role cause");
  reg_read(A_IRQ_STATUS, data);
  check(!data[IRQ_BIT_ROLE] && data[IRQ_BIT_AS_CAPABLE], $sformatf(
        "IRQ_STATUS 0x%03h after clearing the role cause", data));
  reg_write(A_IRQ_STATUS, 32'h1 << IRQ_BIT_AS_CAPABLE);
  reg_read(A_IRQ_STATUS, data);
  check(!data[IRQ_BIT_AS_CAPABLE] && data[IRQ_BIT_NEIGHBOR], $sformatf(
        "IRQ_STATUS 0x%03h after clearing the asCapable cause", data));
  reg_write(A_IRQ_STATUS, 32'h3FFF);
  reg_expect(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing every cause");

  // A new desired role
  roles[2][0] = (roles[2][0] == 2'd1) ? 2'd2 : 2'd1;
  reg_write(A_WINDOW + 16'(16 * (4 * 2 + 0)), 32'(roles[2][0]));
  wait_cycles(4);
  check(irq === 1'b1, "irq not raised by a desired-role change");
  expect_roles(roles, capable, ext, domains, "after a desired-role change");
  reg_write(A_IRQ_STATUS, 32'h1FF);

  // External configuration off for domain 1: both ports master under the BMCA
  ext[1] = 1'b0;
  reg_write(A_EXT_PORT_CFG, 32'(ext));
  wait_cycles(200);
  expect_roles(roles, capable, ext, domains, "with domain 1 external configuration off");
  reg_write(A_IRQ_STATUS, 32'h1FF);

  // Link down on the XGMII port: port down, asCapable and roles cleared
  @(posedge clk);
  #0.4 link_up[NG] = 1'b0;
  change_edge = u_axil.edge_count;
  irq_after("link_up fell", 4, 8, change_edge);
  capable[NG] = 1'b0;
  reg_expect(A_PORT_UP, 32'(ports & ~(NP'(1) << NG)), "PORT_UP after link down");
  reg_expect(A_AS_CAPABLE, 32'(capable), "AS_CAPABLE after link down");
  expect_roles(roles, capable, ext, domains, "after link down");
  reg_write(A_IRQ_STATUS, 32'h1FF);
  wait_cycles(2);
  check(irq === 1'b0, "irq still high after clearing");

  // PORT_ENABLE cleared on the GMII port
  reg_write(A_PORT_ENABLE, 32'(ports & ~(NP'(1) << 2)));
  capable[2] = 1'b0;
  wait_cycles(8);
  reg_expect(A_AS_CAPABLE, 32'(capable), "AS_CAPABLE after PORT_ENABLE cleared");
  expect_roles(roles, capable, ext, domains, "after PORT_ENABLE cleared");
  check(irq === 1'b1, "irq not raised when PORT_ENABLE took the roles away");
  reg_write(A_IRQ_STATUS, 32'h1FF);

  // Both ports back: asCapable again after two exchanges
  reg_write(A_PORT_ENABLE, 32'(ports));
  link_up[NG] = 1'b1;
  wait_as_capable(ports, 400);
  capable = ports;
  #(2.5 * peer_signaling_period());
  wait_cycles(200);
  expect_roles(roles, capable, ext, domains, "with both ports back");
  reg_read(A_IRQ_STATUS, data);
  check(data[IRQ_BIT_ROLE], "role cause not set when the roles came back");
  foreach (peer_on[p]) peer_on[p] = 1'b0;
endtask

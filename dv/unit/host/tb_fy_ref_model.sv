// Directed checks of the reference model ordering and region rules.
module tb_fy_ref_model;
  import fy_pkg::*;
  import fy_tb_pkg::*;

  fy_ref_model model;
  int unsigned failures = 0;
  int unsigned checks = 0;
  logic [BURST_ADDR_W-1:0] block = 27'h12345;

  function automatic logic [AXI_DATA_W-1:0] fill_byte(logic [7:0] value);
    return {32{value}};
  endfunction

  function automatic fy_wr_rec add(int port, longint unsigned seq, time t_aw, time t_b,
                                   logic [7:0] value, logic [AXI_STRB_W-1:0] strb = '1,
                                   bit optional = 0);
    fy_wr_rec rec;
    rec = new();
    rec.port = port;
    rec.seq = seq;
    rec.t_aw = t_aw;
    rec.t_b = t_b;
    rec.b_done = (t_b != 0);
    rec.optional = optional;
    rec.strb = strb;
    rec.data = fill_byte(value);
    model.add_write(rec, block, 0);
    return rec;
  endfunction

  // Bytes below split hold low, the others high.
  function automatic logic [AXI_DATA_W-1:0] split_bytes(logic [7:0] low, logic [7:0] high,
                                                        int split);
    logic [AXI_DATA_W-1:0] value;
    for (int b = 0; b < AXI_STRB_W; b++) value[b*8+:8] = (b < split) ? low : high;
    return value;
  endfunction

  task automatic expect_read(string name, time t_ar, time t_r, logic [AXI_DATA_W-1:0] data,
                             bit allowed);
    string result;
    result = model.check_read(block, t_ar, t_r, data);
    checks++;
    if ((result == "") != allowed) begin
      failures++;
      $display("FAIL %s: expected %s, model says '%s'", name, allowed ? "allowed" : "refused",
               result);
    end
  endtask

  task automatic expect_region(string name, fy_region_result_e got, fy_region_result_e want);
    checks++;
    if (got != want) begin
      failures++;
      $display("FAIL %s: region result %s, expected %s", name, got.name(), want.name());
    end
  endtask

  initial begin
    fy_wr_rec rec;
    model = new();
    model.prune_length = 1000;

    // Never written: any value
    expect_read("unwritten", 5, 6, fill_byte(8'h5A), 1);

    // B before AR: must be seen
    rec = add(0, 1, 10, 20, 8'hA1);
    expect_read("after B", 30, 40, fill_byte(8'hA1), 1);
    expect_read("stale after B", 30, 40, fill_byte(8'h00), 0);

    // Write overlapping the read: old or new, per byte
    rec = add(1, 1, 35, 60, 8'hC3);
    expect_read("overlap old", 40, 50, fill_byte(8'hA1), 1);
    expect_read("overlap new", 40, 50, fill_byte(8'hC3), 1);
    expect_read("overlap other", 40, 50, fill_byte(8'h77), 0);
    expect_read("AW after R", 30, 34, fill_byte(8'hC3), 0);
    expect_read("ordered later", 70, 80, fill_byte(8'hC3), 1);
    expect_read("ordered earlier", 70, 80, fill_byte(8'hA1), 0);

    // Two ports overlapping in time: either order
    rec = add(0, 2, 100, 130, 8'hE5);
    rec = add(1, 2, 110, 120, 8'hF6);
    expect_read("cross port first", 140, 150, fill_byte(8'hE5), 1);
    expect_read("cross port second", 140, 150, fill_byte(8'hF6), 1);
    expect_read("cross port both hidden", 140, 150, fill_byte(8'hC3), 0);

    // One port: AW order whatever the B times
    rec = add(2, 1, 200, 210, 8'h17);
    rec = add(2, 2, 205, 215, 8'h28);
    expect_read("same port last", 220, 230, fill_byte(8'h28), 1);
    expect_read("same port first", 220, 230, fill_byte(8'h17), 0);

    // Strobes: lower half from the newer write, upper half from the older
    rec = add(0, 3, 300, 310, 8'h39, {16'h0000, 16'hFFFF});
    expect_read("merged", 320, 330, {{16{8'h28}}, {16{8'h39}}}, 1);
    expect_read("merged stale upper", 320, 330, {{16{8'h17}}, {16{8'h39}}}, 0);
    expect_read("merged stale lower", 320, 330, fill_byte(8'h28), 0);

    // A write cut by a port reset may or may not have landed
    rec = add(3, 1, 390, 400, 8'h4A, '1, 1);
    expect_read("optional landed", 410, 420, fill_byte(8'h4A), 1);
    expect_read("optional not landed", 410, 420, {{16{8'h28}}, {16{8'h39}}}, 1);
    expect_read("optional neither", 410, 420, fill_byte(8'h17), 0);

    // Pruning keeps every answer
    model.prune(block, 1000);
    expect_read("pruned landed", 1010, 1020, fill_byte(8'h4A), 1);
    expect_read("pruned merged", 1010, 1020, {{16{8'h28}}, {16{8'h39}}}, 1);
    expect_read("pruned stale", 1010, 1020, fill_byte(8'hE5), 0);
    checks++;
    if (model.blocks[block].size() != 3) begin
      failures++;
      $display("FAIL prune: %0d records left, expected 3", model.blocks[block].size());
    end

    // Whole requests: two ports overlapping in time, either order but each whole
    block = 27'h00777;
    rec   = add(0, 10, 500, 530, 8'h61);
    rec   = add(1, 10, 510, 520, 8'h72);
    expect_read("whole first", 540, 550, fill_byte(8'h61), 1);
    expect_read("whole second", 540, 550, fill_byte(8'h72), 1);
    expect_read("torn halves", 540, 550, split_bytes(8'h61, 8'h72, 16), 0);
    expect_read("torn one byte", 540, 550, split_bytes(8'h72, 8'h61, 1), 0);
    checks++;
    if (model.order_checks == 0) begin
      failures++;
      $display("FAIL whole-request search never explained a read");
    end

    // Partial strobes: bytes 0 to 15 and 8 to 23 overlap on 8 to 15
    rec = add(2, 10, 600, 630, 8'h83, {16'h0000, 16'hFFFF});
    rec = add(3, 10, 610, 620, 8'h94, {8'h00, 16'hFFFF, 8'h00});
    expect_read("strobes one order", 640, 650, {{8{8'h61}}, {8{8'h94}}, {8{8'h94}}, {8{8'h83}}}, 1);
    expect_read("strobes other order", 640, 650, {{8{8'h72}}, {8{8'h94}}, {8{8'h83}}, {8{8'h83}}},
                1);
    expect_read("strobes torn in overlap", 640, 650, {
                {8{8'h61}}, {8{8'h94}}, {4{8'h94}}, {4{8'h83}}, {8{8'h83}}}, 0);
    expect_read("strobes torn underneath", 640, 650, {
                {4{8'h61}}, {4{8'h72}}, {8{8'h94}}, {8{8'h94}}, {8{8'h83}}}, 0);

    // A write still in flight during the read: all of it or none of it
    rec = add(2, 11, 700, 0, 8'hA5, {16'hFFFF, 16'h0000});
    expect_read("in flight absent", 690, 710, {{8{8'h61}}, {8{8'h94}}, {8{8'h94}}, {8{8'h83}}}, 1);
    expect_read("in flight present", 690, 710, {{16{8'hA5}}, {8{8'h94}}, {8{8'h83}}}, 1);
    expect_read("in flight half", 690, 710, {{8{8'hA5}}, {8{8'h94}}, {8{8'h94}}, {8{8'h83}}}, 0);

    // Same port in AW order: the later write present means the earlier too
    block = 27'h00999;
    rec   = add(0, 19, 770, 780, 8'h00);
    rec   = add(1, 20, 800, 0, 8'h11, {16'h0000, 16'hFFFF});
    rec   = add(1, 21, 805, 0, 8'h22, {16'hFFFF, 16'h0000});
    expect_read("port order none", 790, 810, fill_byte(8'h00), 1);
    expect_read("port order first", 790, 810, split_bytes(8'h11, 8'h00, 16), 1);
    expect_read("port order both", 790, 810, split_bytes(8'h11, 8'h22, 16), 1);
    expect_read("port order second alone", 790, 810, split_bytes(8'h00, 8'h22, 16), 0);

    // A write hidden by a later one still sits between two others
    block = 27'h00AAA;
    rec   = add(0, 30, 900, 910, 8'h31);
    rec   = add(1, 30, 920, 930, 8'h42, {16'h0000, 16'hFFFF});
    rec   = add(2, 30, 940, 950, 8'h53, {16'h0000, 16'hFFFF});
    expect_read("hidden between", 960, 970, split_bytes(8'h53, 8'h31, 16), 1);
    expect_read("hidden between stale", 960, 970, split_bytes(8'h42, 8'h31, 16), 0);

    // A hidden write ordered before a write of its port still in flight, which
    // the read may or may not see
    block = 27'h00BBB;
    rec   = add(0, 40, 1000, 1010, 8'h61);
    rec   = add(0, 41, 1001, 1011, 8'h62, {16'h0000, 16'hFFFF});
    rec   = add(1, 40, 1020, 1030, 8'h63, {16'h0000, 16'hFFFF});
    rec   = add(0, 42, 1040, 0, 8'h64, {16'hFFFF, 16'h0000});
    expect_read("hidden before in flight", 1035, 1050, split_bytes(8'h63, 8'h61, 16), 1);
    expect_read("hidden with in flight", 1035, 1050, split_bytes(8'h63, 8'h64, 16), 1);
    expect_read("hidden stale", 1035, 1050, split_bytes(8'h62, 8'h61, 16), 0);
    block = 27'h12345;

    // Controller reset: content undefined
    model.clear_memory();
    expect_read("after clear", 2000, 2010, fill_byte(8'h99), 1);

    // Regions: version use with the crossing latency
    model.region_latency = 50;
    model.write_region_base(0, 1, {1'b0, 1'b1, 1'b1, 1'b1, 8'h0, 20'h00010}, 100);
    model.write_region_limit(0, 1, 32'h0000_0010, 101);
    model.write_region_limit(0, 0, 32'h0000_000F, 102);
    expect_region("old table", model.region_check(0, 32'h0002_0000, 0, 10, 90), REGION_PASS);
    expect_region("inside change", model.region_check(0, 32'h0002_0000, 0, 95, 120), REGION_EITHER);
    expect_region("after latency", model.region_check(0, 32'h0002_0000, 0, 200, 220), REGION_FAIL);
    expect_region("second region", model.region_check(0, 32'h0001_0040, 1, 200, 220), REGION_PASS);
    expect_region("other port", model.region_check(1, 32'h0002_0000, 0, 200, 220), REGION_PASS);

    if (failures == 0) $display("PASS ref-model: %0d checks", checks);
    else $display("FAIL ref-model: %0d of %0d checks", failures, checks);
    $finish;
  end

endmodule

// Read a copy, flip the masked bits and hold the result on it. The forced value
// lives in a module variable because a force may not name an automatic one.
`define KK_UPSET_FORCE(target, msb, cast) \
  if (slot == 0) begin \
    upset_value0[msb:0] = target ^ mask[msb:0]; \
    force target = cast(upset_value0[msb:0]); \
  end else begin \
    upset_value1[msb:0] = target ^ mask[msb:0]; \
    force target = cast(upset_value1[msb:0]); \
  end

module tb_upsets;

  import tb_pkg::*;

  // forced values, declared ahead of the sites that use them
  localparam int ValueWidth = 4096;
  logic [ValueWidth-1:0] upset_value0;
  logic [ValueWidth-1:0] upset_value1;

`ifdef KK_UPSETS
`include "tb_upset_sites.svh"
`else
  localparam int UpsetSites = 0;
  localparam int UpsetWidthMax = 1;
  localparam int UpsetWidth[1] = '{1};
  localparam int UpsetGroup[1] = '{0};
  localparam int UpsetCopy[1] = '{0};
  localparam int UpsetUnit[1] = '{0};
  localparam int UpsetStage[1] = '{0};

  task automatic upset_force(input int slot, input int site, input logic [UpsetWidthMax-1:0] mask);
    $fatal(1, "upset %0d/%0d/%0b asked of a build without upset sites", slot, site, mask);
  endtask

  task automatic upset_release(input int site);
    $fatal(1, "upset %0d released in a build without upset sites", site);
  endtask
`endif

  localparam int ResetSyncCopy = 3;
  localparam int PairEvery = 10;
  localparam int PairTries = 1000;

  // a copy held in reset by a synchronizer upset needs about three cycles to recover
  localparam int MinGap = 8;
  localparam int Margin = 64;

  typedef struct packed {
    int cycle;
    int site_a;
    int bit_a;
    int site_b;
    int bit_b;
  } upset_t;

  upset_t schedule[$];
  int pool[$];
  int next;
  int injected;
  int events;

  function automatic int site_count();
    return UpsetSites;
  endfunction

  // sites that a plan may draw, every site or those of one unit
  function automatic void fill_pool(int unit);
    pool.delete();
    for (int s = 0; s < UpsetSites; s++) begin
      if (unit < 0 || UpsetUnit[s] == unit) pool.push_back(s);
    end
  endfunction

  // synchronizer sites first, so that a short campaign still reaches them
  function automatic void site_order(ref int order[$]);
    int others[$];
    int pick;
    order.delete();
    foreach (pool[i]) begin
      if (UpsetCopy[pool[i]] == ResetSyncCopy) order.push_back(pool[i]);
      else others.push_back(pool[i]);
    end
    while (others.size() > 0) begin
      pick = int'(random_below(others.size()));
      order.push_back(others[pick]);
      others.delete(pick);
    end
  endfunction

  // a partner in another voter group and another copy, never a synchronizer
  function automatic int partner(int site);
    int other;
    int pick;
    if (UpsetCopy[site] == ResetSyncCopy) return -1;
    for (int i = 0; i < PairTries; i++) begin
      pick  = int'(random_below(pool.size()));
      other = pool[pick];
      if (UpsetCopy[other] != ResetSyncCopy && UpsetGroup[other] != UpsetGroup[site] &&
          UpsetCopy[other] != UpsetCopy[site]) begin
        return other;
      end
    end
    return -1;
  endfunction

  // beyond one pass over every site, upsets fall on flops, so wide sites draw more
  function automatic int weighted_site();
    longint total;
    longint pick;
    total = 0;
    foreach (pool[i]) total += longint'(UpsetWidth[pool[i]]);
    pick = longint'(random_next()) * total >> 32;
    foreach (pool[i]) begin
      if (pick < longint'(UpsetWidth[pool[i]])) return pool[i];
      pick -= longint'(UpsetWidth[pool[i]]);
    end
    return pool[pool.size()-1];
  endfunction

  task automatic plan(input int count, input int cycles, input int unit);
    int order[$];
    int fresh[$];
    int spacing;
    upset_t entry;
    if (UpsetSites == 0) $fatal(1, "this build holds no upset sites");
    fill_pool(unit);
    if (pool.size() == 0) $fatal(1, "unit %0d holds no upset sites", unit);
    if (UpsetWidthMax > ValueWidth) $fatal(1, "an upset site is wider than %0d bits", ValueWidth);
    spacing = (cycles - 2 * Margin) / count;
    if (spacing < MinGap) begin
      $fatal(1, "%0d cycles of vectors are too short for %0d upsets %0d cycles apart", cycles, count, MinGap);
    end
    site_order(order);
    schedule.delete();
    for (int i = 0; i < count; i++) begin
      // A plan kept to one unit passes over its sites again, so that a site drawn into a pair
      // also takes single upsets.
      if (unit >= 0 && i == order.size()) begin
        site_order(fresh);
        order = {order, fresh};
      end
      entry.cycle  = Margin + i * spacing + int'(random_below(spacing - MinGap + 1));
      entry.site_a = (i < order.size()) ? order[i] : weighted_site();
      entry.bit_a  = int'(random_below(UpsetWidth[entry.site_a]));
      entry.site_b = (i % PairEvery == PairEvery - 1) ? partner(entry.site_a) : -1;
      entry.bit_b  = (entry.site_b >= 0) ? int'(random_below(UpsetWidth[entry.site_b])) : 0;
      schedule.push_back(entry);
    end
    $display("upset plan: %0d events over %0d sites, one in %0d a pair", count, pool.size(), PairEvery);
    if (unit >= 0) $display("upset plan keeps to the %0d sites of unit %0d", pool.size(), unit);
    if (count < pool.size()) $display("upset plan reaches %0d of the %0d sites", count, pool.size());
  endtask

  // plan file, one line per upset, read by the reference model
  localparam string PlanHeader = "event cycle unit site bit copy group pair stage";

  function automatic string plan_line(int index, bit second);
    int site;
    int bit_index;
    bit pair;
    pair = schedule[index].site_b >= 0;
    site = second ? schedule[index].site_b : schedule[index].site_a;
    bit_index = second ? schedule[index].bit_b : schedule[index].bit_a;
    return $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d %0d", index, schedule[index].cycle, UpsetUnit[site], site,
                     bit_index, UpsetCopy[site], UpsetGroup[site], pair, UpsetStage[site]);
  endfunction

  task automatic write_plan(input string path);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write the upset plan %s", path);
    $fdisplay(fd, "%s", PlanHeader);
    foreach (schedule[i]) begin
      $fdisplay(fd, "%s", plan_line(i, 1'b0));
      if (schedule[i].site_b >= 0) $fdisplay(fd, "%s", plan_line(i, 1'b1));
    end
    $fclose(fd);
    $display("upset plan written to %s", path);
  endtask

  // the model predicted the run from this file, so the draw of this run must match it line by line
  task automatic check_plan(input string path);
    int fd;
    int lines;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot read the upset plan %s", path);
    if ($fgets(text, fd) == 0 || text != {PlanHeader, "\n"}) $fatal(1, "%s does not start with the plan header", path);
    lines = 0;
    foreach (schedule[i]) begin
      for (int second = 0; second < 2; second++) begin
        if (second == 1 && schedule[i].site_b < 0) continue;
        if ($fgets(text, fd) == 0) $fatal(1, "%s ends at event %0d", path, i);
        if (text != {plan_line(i, second[0]), "\n"}) begin
          $fatal(1, "%s differs from this run's draw at event %0d:\n  file %s  drawn %s", path, i, text,
                 plan_line(i, second[0]));
        end
        lines++;
      end
    end
    if ($fgets(text, fd) != 0 && text != "") $fatal(1, "%s holds more than the %0d upsets drawn", path, lines);
    $fclose(fd);
    $display("upset plan matches %s, %0d upsets", path, lines);
  endtask

  task automatic restart();
    next = 0;
  endtask

  // force in mid-cycle and release before the edge, which then repairs the copy
  task automatic apply(input int cycle);
    upset_t entry;
    if (next >= schedule.size() || schedule[next].cycle != cycle) return;
    entry = schedule[next];
    upset_force(0, entry.site_a, UpsetWidthMax'(1) << entry.bit_a);
    if (entry.site_b >= 0) upset_force(1, entry.site_b, UpsetWidthMax'(1) << entry.bit_b);
    #1;
    upset_release(entry.site_a);
    if (entry.site_b >= 0) upset_release(entry.site_b);
    injected += (entry.site_b >= 0) ? 2 : 1;
    events++;
    next++;
  endtask

endmodule

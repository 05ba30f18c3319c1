// Weight-set timing monitor

module pnp_wset_mon
  import pnp_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_clear,
    input logic  i_kreq_valid,
    input logic  i_kreq_ready,
    input kreq_t i_kreq,
    input logic  i_kset_full,
    input logic  i_swapped,
    input logic  i_step_valid,
    input logic  i_step_ready,
    input step_t i_step,
    input logic  i_mac_busy
);

  localparam int unsigned MAX_LAYERS = 64;
  localparam int unsigned TRACE_LIMIT = 400;

  typedef struct {
    longint sets;
    longint swaps;
    longint longest;
    longint longest_at;
    longint total;
    longint request_latest;
    bit     request_seen;
    longint request_to_full;
    longint start_to_full;
    longint pass_shortest;
    longint pass_longest;
    longint idle;
    longint idle_after_full;
    longint full_to_step;
    mode_e  mode;
    bit     fp16;
    bit     mode_seen;
  } layer_stats_t;

  // Cycle count, as the testbench counts
  longint cycle = 0;

  // Weight sets of each layer from the script; none means one record for the case
  longint layer_sets[$];
  bit cut = 1'b0;

  // Pairing since the last reset or clear: requests waiting for their set, the open swap
  longint request_q[$];
  longint full_q[$];
  longint sets_full = 0;
  longint sets_swapped = 0;
  longint swap_steps = 0;
  longint swap_cycle = 0;
  longint idle_since_swap = 0;
  longint idle_after_full = 0;
  bit swap_open = 1'b0;
  bit full_r = 1'b0;

  // Results
  layer_stats_t stats[MAX_LAYERS];
  longint boundary[MAX_LAYERS];
  bit boundary_seen[MAX_LAYERS];
  int unsigned unmatched = 0;
  int unsigned restarts = 0;
  int unsigned traced = 0;
  bit trace = 1'b0;

  initial begin
    trace = $test$plusargs("wset_trace");
    for (int i = 0; i < MAX_LAYERS; i++) begin
      stats[i].sets = 0;
      stats[i].swaps = 0;
      stats[i].longest = 0;
      stats[i].longest_at = 0;
      stats[i].total = 0;
      stats[i].request_latest = 0;
      stats[i].request_seen = 1'b0;
      stats[i].request_to_full = 0;
      stats[i].start_to_full = 0;
      stats[i].pass_shortest = -1;
      stats[i].pass_longest = 0;
      stats[i].idle = 0;
      stats[i].idle_after_full = 0;
      stats[i].full_to_step = 0;
      stats[i].mode = MODE_DIRECT;
      stats[i].fp16 = 1'b0;
      stats[i].mode_seen = 1'b0;
      boundary[i] = 0;
      boundary_seen[i] = 1'b0;
    end
  end

  // Set the weight sets of each layer, before the first request
  function automatic void set_layers(longint sets[$]);
    layer_sets = sets;
    cut = 1'b1;
  endfunction

  // Layer of a set by its number since the start
  function automatic int unsigned layer_of(longint set);
    longint base;
    if (!cut) return 0;
    base = 0;
    foreach (layer_sets[i]) begin
      base += layer_sets[i];
      if (set < base) return (i < MAX_LAYERS) ? i : MAX_LAYERS - 1;
    end
    return (layer_sets.size() < MAX_LAYERS) ? layer_sets.size() : MAX_LAYERS - 1;
  endfunction

  // Drop the pairing; the counts of sets restart. Only a request or a full set still waiting
  // breaks the record, because the last swap of a run is never followed by a set.
  function automatic void restart();
    if (request_q.size() != 0 || sets_full != sets_swapped) restarts++;
    request_q.delete();
    full_q.delete();
    sets_full = 0;
    sets_swapped = 0;
    swap_steps = 0;
    swap_open = 1'b0;
  endfunction

  // Record one swap-to-full interval of set number set (the set that became full)
  function automatic void note_interval(longint set, longint request);
    int unsigned layer;
    int unsigned previous;
    longint took;
    longint request_lead;
    longint start;
    layer = layer_of(set);
    previous = layer_of(set - 1);
    took = cycle - swap_cycle;
    request_lead = request - swap_cycle;
    start = (request > swap_cycle) ? request : swap_cycle;
    if (trace && traced < TRACE_LIMIT) begin
      $display(
          "Weight set %0d of layer %0d: swap at %0d, request %0d, full at %0d, swap to full %0d, array idle %0d",
          set, layer, swap_cycle, request_lead, cycle, took, idle_since_swap);
      traced++;
    end
    if (layer != previous) begin
      boundary[previous] = took;
      boundary_seen[previous] = 1'b1;
      return;
    end
    stats[layer].swaps++;
    stats[layer].total += took;
    stats[layer].idle += idle_since_swap;
    if (took > stats[layer].longest) begin
      stats[layer].longest = took;
      stats[layer].longest_at = swap_cycle;
    end
    if (cycle - start > stats[layer].start_to_full) stats[layer].start_to_full = cycle - start;
    if (!stats[layer].request_seen || request_lead > stats[layer].request_latest) begin
      stats[layer].request_latest = request_lead;
      stats[layer].request_seen   = 1'b1;
    end
  endfunction

  // Follow requests, sets and swaps
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n || i_clear) begin
      restart();
      full_r <= 1'b0;
    end else begin
      // Swap of the full set into the array
      if (i_swapped) begin
        if (sets_swapped >= sets_full) begin
          unmatched++;
        end else begin
          int unsigned layer;
          longint pass;
          layer = layer_of(sets_swapped);
          pass  = cycle - swap_cycle;
          if (sets_swapped > 0 && layer_of(sets_swapped - 1) == layer) begin
            if (stats[layer].pass_shortest < 0 || pass < stats[layer].pass_shortest)
              stats[layer].pass_shortest = pass;
            if (pass > stats[layer].pass_longest) stats[layer].pass_longest = pass;
            stats[layer].idle_after_full += idle_after_full;
            if (trace && traced < TRACE_LIMIT) begin
              $display(
                  "Weight set %0d of layer %0d: swapped at %0d, %0d cycles after the swap before it, array idle %0d after full",
                  sets_swapped, layer, cycle, pass, idle_after_full);
              traced++;
            end
          end
          sets_swapped++;
          swap_open = 1'b1;
          swap_cycle = cycle;
          idle_since_swap = 0;
          idle_after_full = 0;
        end
      end else if (!i_mac_busy && swap_open) begin
        idle_since_swap++;
      end else if (!i_mac_busy && sets_full > sets_swapped && sets_swapped > 0) begin
        idle_after_full++;
      end

      // Swap step leaving the sequencer; its set must be full already
      if (i_step_valid && i_step_ready && i_step.swap) begin
        if (full_q.size() == 0) begin
          unmatched++;
        end else begin
          int unsigned layer;
          longint full_at;
          layer   = layer_of(swap_steps);
          full_at = full_q.pop_front();
          if (cycle - full_at > stats[layer].full_to_step)
            stats[layer].full_to_step = cycle - full_at;
          swap_steps++;
        end
      end

      // Weight request taken by the kernel transform
      if (i_kreq_valid && i_kreq_ready) begin
        int unsigned layer;
        layer = layer_of(sets_full + longint'(request_q.size()));
        request_q.push_back(cycle);
        if (!stats[layer].mode_seen) begin
          stats[layer].mode = i_kreq.mode;
          stats[layer].fp16 = i_kreq.fp16;
          stats[layer].mode_seen = 1'b1;
        end
      end

      // Rising full-set indication completes the oldest request
      if (i_kset_full && !full_r) begin
        longint request;
        int unsigned layer;
        if (request_q.size() == 0) begin
          unmatched++;
          request = cycle;
        end else begin
          request = request_q.pop_front();
        end
        layer = layer_of(sets_full);
        stats[layer].sets++;
        if (cycle - request > stats[layer].request_to_full)
          stats[layer].request_to_full = cycle - request;
        if (swap_open && sets_swapped == sets_full) begin
          note_interval(sets_full, request);
          swap_open = 1'b0;
        end else if (sets_full != 0) begin
          unmatched++;
        end
        full_q.push_back(cycle);
        sets_full++;
      end
      full_r <= i_kset_full;
    end
  end

  // Print the record of each layer and of each layer boundary
  function automatic void report();
    int unsigned layers;
    string mean;
    layers = cut ? layer_sets.size() : 1;
    if (layers > MAX_LAYERS) layers = MAX_LAYERS;
    for (int i = 0; i < layers; i++) begin
      mean = (stats[i].swaps == 0) ? "-" :
          $sformatf("%0.1f", real'(stats[i].total) / real'(stats[i].swaps));
      $display(
          "Weight sets %s: %0s %0s, %0d sets, %0d swaps to a set of the layer, swap to full longest %0d mean %s cycles (swap at cycle %0d), swap to swap shortest %0d longest %0d cycles, latest request %0d cycles from its swap, later of swap and request to full longest %0d cycles, request to full longest %0d cycles, full to swap step longest %0d cycles, array idle before full %0d and after full %0d cycles",
          cut ? $sformatf("layer %0d", i) : "of the case", stats[i].fp16 ? "FP16" : "INT8",
          stats[i].mode.name(), stats[i].sets, stats[i].swaps, stats[i].longest, mean,
          stats[i].longest_at, stats[i].pass_shortest, stats[i].pass_longest,
          stats[i].request_latest, stats[i].start_to_full, stats[i].request_to_full,
          stats[i].full_to_step, stats[i].idle, stats[i].idle_after_full);
      if (cut && i + 1 < layers && boundary_seen[i]) begin
        $display(
            "Weight sets boundary %0d: swap to the first full set of layer %0d took %0d cycles", i,
            i + 1, boundary[i]);
      end
    end
    if (unmatched != 0 || restarts != 0) begin
      $display("Weight sets: %0d unmatched events, pairing restarted %0d times by a reset or clear",
               unmatched, restarts);
    end
  endfunction

  // Check the counts of each layer against the script; returns the number of failures
  function automatic int unsigned check_counts();
    int unsigned failed;
    failed = 0;
    if (!cut) return 0;
    foreach (layer_sets[i]) begin
      if (i < MAX_LAYERS && stats[i].sets != layer_sets[i]) begin
        $display("CHECK FAILED: weight sets of layer %0d: %0d full, the model's passes %0d", i,
                 stats[i].sets, layer_sets[i]);
        failed++;
      end
    end
    if (unmatched != 0 || restarts != 0) begin
      $display("CHECK FAILED: weight-set record broken: %0d unmatched events, %0d restarts",
               unmatched, restarts);
      failed++;
    end
    return failed;
  endfunction

endmodule

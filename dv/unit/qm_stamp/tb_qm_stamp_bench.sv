// Stamp pick bench for one configuration

module tb_qm_stamp_bench
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgSmall,
    parameter string Name = "small",
    parameter int unsigned RandomPicks = 60000
) (
    input  logic start,
    output logic done
);

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned NumCand = Cfg.num_ports;
  localparam int unsigned StampBits = Cfg.stamp_bits;
  localparam int unsigned IdBits = krn_clog2(NumCand);
  localparam int unsigned SetSize = 4;
  localparam int unsigned NumSets = (NumCand + SetSize - 1) / SetSize;
  localparam longint Range = longint'(1) << StampBits;
  localparam longint Half = Range / 2;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned ShownErrors = 5;

  // Classes of a pick with two or more valid candidates, by the spread of their arrival cycles
  typedef enum int {
    OrderPlain,
    OrderWrap,
    OrderTie,
    HalfApart,
    HalfYoungerTaken,
    BeyondBeats,
    BeyondSetPick,
    BeyondLowest,
    BeyondSetLowest,
    PairBelowHalf,
    PairAtHalf,
    PairBeyondHalf,
    NumClasses
  } class_e;

  localparam string ClassName[NumClasses] = '{
      "spread below half, no wrap",
      "spread below half, across the wrap",
      "spread below half, stamp tie",
      "spread exactly half",
      "spread exactly half, younger taken",
      "spread beyond half, one beats all",
      "spread beyond half, set pick that beats the others",
      "spread beyond half, lowest valid taken",
      "spread beyond half, a set without a pick that beats all",
      "candidate pairs below half apart",
      "candidate pairs exactly half apart",
      "candidate pairs beyond half apart"
  };

  logic                                   clk;
  logic                                   rst_n;

  // DUT ports
  logic   [   NumCand-1:0]                cand_valid;
  logic   [   NumCand-1:0][StampBits-1:0] cand_stamp;
  logic                                   take;
  logic                                   found;
  logic   [    IdBits-1:0]                winner;

  // Reference state
  longint                                 arrival      [   NumCand];
  longint                                 now;
  int                                     model_last;
  longint                                 cycle;
  longint                                 picks;
  longint                                 checked;
  longint                                 class_count  [NumClasses];
  longint                                 class_errors [NumClasses];
  bit     [NumClasses-1:0]                pick_classes;
  longint                                 errors;

  krn_qm_pick #(
      .NumCand  (NumCand),
      .StampBits(StampBits)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cand_valid(cand_valid),
      .cand_stamp(cand_stamp),
      .take      (take),
      .found     (found),
      .winner    (winner)
  );

  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  // Reference model

  function automatic longint stamp_of(int cand);
    return arrival[cand] & (Range - 1);
  endfunction

  function automatic int rank_of(int cand);
    return (cand - model_last - 1 + 2 * int'(NumCand)) % int'(NumCand);
  endfunction

  // Whether candidate a goes ahead of candidate b by its stamp alone. A stamp less than half
  // the range behind another is older across the wrap. Equal stamps go in round-robin order
  // after the last winner, and stamps exactly half apart in the later round-robin order.
  function automatic bit goes_ahead(int a, int b);
    longint gap = (stamp_of(b) - stamp_of(a)) & (Range - 1);
    if (gap == 0) begin
      return rank_of(a) < rank_of(b);
    end
    if (gap == Half) begin
      return rank_of(a) > rank_of(b);
    end
    return gap < Half;
  endfunction

  // Take the member that goes ahead of every other member, else the lowest member
  function automatic int pick_among(int members[$], output bit beats_all);
    for (int m = 0; m < members.size(); m++) begin
      bit ahead;
      ahead = 1'b1;
      for (int n = 0; n < members.size(); n++) begin
        if (n != m && !goes_ahead(members[m], members[n])) begin
          ahead = 1'b0;
        end
      end
      if (ahead) begin
        beats_all = 1'b1;
        return members[m];
      end
    end
    beats_all = 1'b0;
    return members[0];
  endfunction

  // Pick within each set of four, then among the set picks, else the lowest valid candidate
  function automatic int rule_pick(output bit set_fallback, output bit final_fallback,
                                   output int set_count);
    int set_picks[$];
    int lowest = -1;
    bit beats_all;
    int choice;
    set_fallback = 1'b0;
    for (int g = 0; g < int'(NumSets); g++) begin
      int members[$];
      for (int i = g * SetSize; i < (g + 1) * SetSize && i < int'(NumCand); i++) begin
        if (cand_valid[i]) begin
          members.push_back(i);
        end
      end
      if (members.size() != 0) begin
        set_picks.push_back(pick_among(members, beats_all));
        if (!beats_all) begin
          set_fallback = 1'b1;
        end
      end
    end
    for (int i = int'(NumCand) - 1; i >= 0; i--) begin
      if (cand_valid[i]) begin
        lowest = i;
      end
    end
    set_count = set_picks.size();
    choice = pick_among(set_picks, beats_all);
    final_fallback = !beats_all;
    return final_fallback ? lowest : choice;
  endfunction

  // Oldest arrival, ties in round-robin order after the last winner
  function automatic int oldest_pick();
    int best = -1;
    for (int i = 0; i < int'(NumCand); i++) begin
      if (cand_valid[i]) begin
        if (best < 0 || arrival[i] < arrival[best]) begin
          best = i;
        end else if (arrival[i] == arrival[best] && rank_of(i) < rank_of(best)) begin
          best = i;
        end
      end
    end
    return best;
  endfunction

  // Checks

  // Count a class of this pick, so that a mismatch is charged to each of its classes
  function automatic void count(class_e kind);
    class_count[kind]++;
    if (kind < PairBelowHalf) begin
      pick_classes[kind] = 1'b1;
    end
  endfunction

  function automatic void report_error(string label, int expected);
    errors++;
    if (errors <= ShownErrors) begin
      $display("%s: ERROR at pick %0d (%s): last winner %0d, expected %0d, seen %0d", Name, picks,
               label, model_last, expected, winner);
      for (int i = 0; i < int'(NumCand); i++) begin
        if (cand_valid[i]) begin
          $display("%s:   candidate %0d arrival %0d stamp %0d rank %0d", Name, i, arrival[i],
                   stamp_of(i), rank_of(i));
        end
      end
    end
  endfunction

  // Check the pick of the driven inputs and return whether it matched
  function automatic bit check_pick(output int expected);
    int valid_count = 0;
    longint first = 0;
    longint latest = 0;
    longint spread;
    int oldest;
    bit set_fallback;
    bit final_fallback;
    int set_count;
    bit king;
    bit tie;
    class_e kind;

    expected     = -1;
    pick_classes = '0;
    if (found !== (cand_valid != '0)) begin
      report_error("found", int'(cand_valid != '0));
      return 1'b0;
    end
    if (cand_valid == '0) begin
      return 1'b1;
    end

    for (int i = 0; i < int'(NumCand); i++) begin
      if (cand_valid[i]) begin
        if (valid_count == 0 || arrival[i] < first) begin
          first = arrival[i];
        end
        if (valid_count == 0 || arrival[i] > latest) begin
          latest = arrival[i];
        end
        valid_count++;
        for (int j = i + 1; j < int'(NumCand); j++) begin
          if (cand_valid[j]) begin
            longint apart;
            apart = arrival[i] - arrival[j];
            apart = (apart < 0) ? -apart : apart;
            count(apart < Half ? PairBelowHalf : apart == Half ? PairAtHalf : PairBeyondHalf);
          end
        end
      end
    end
    spread   = latest - first;
    expected = rule_pick(set_fallback, final_fallback, set_count);
    checked++;

    // within half the range the oldest must win, which the rule must agree with
    if (spread < Half) begin
      oldest = oldest_pick();
      if (oldest != expected) begin
        $fatal(1, "%s: model error at pick %0d, rule takes %0d and the oldest is %0d", Name, picks,
               expected, oldest);
      end
      tie = 1'b0;
      for (int i = 0; i < int'(NumCand); i++) begin
        if (cand_valid[i] && i != oldest && arrival[i] == arrival[oldest]) begin
          tie = 1'b1;
        end
      end
      if (valid_count > 1) begin
        kind = (first / Range != latest / Range) ? OrderWrap : OrderPlain;
        count(kind);
        if (tie) begin
          count(OrderTie);
        end
      end else begin
        kind = OrderPlain;
      end
    end else if (spread == Half) begin
      kind = HalfApart;
      count(HalfApart);
      if (arrival[expected] != first) begin
        count(HalfYoungerTaken);
      end
    end else begin
      // with no candidate ahead of all, a single set pick is its set's lowest member
      king = 1'b1;
      for (int i = 0; i < int'(NumCand); i++) begin
        if (cand_valid[i] && i != expected && !goes_ahead(expected, i)) begin
          king = 1'b0;
        end
      end
      kind = king ? BeyondBeats : (final_fallback || set_count == 1) ? BeyondLowest : BeyondSetPick;
      count(kind);
      if (set_fallback) begin
        count(BeyondSetLowest);
      end
    end

    if (int'(winner) != expected) begin
      for (int c = 0; c < NumClasses; c++) begin
        class_errors[c] += longint'(pick_classes[c]);
      end
      report_error(ClassName[kind], expected);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Stimulus

  task automatic apply_reset();
    rst_n      = 1'b0;
    take       = 1'b0;
    cand_valid = '0;
    cand_stamp = '0;
    repeat (2) @(posedge clk);
    #1;
    rst_n      = 1'b1;
    model_last = int'(NumCand) - 1;
  endtask

  // Drive the candidates from their arrival cycles, check the pick, then clock it
  task automatic pick(logic [NumCand-1:0] valid, bit take_it);
    bit matched;
    int expected;
    cand_valid = valid;
    for (int i = 0; i < int'(NumCand); i++) begin
      cand_stamp[i] = StampBits'(stamp_of(i));
    end
    take = take_it;
    #1;
    matched = check_pick(expected);
    @(posedge clk);
    #1;
    cycle++;
    picks++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "%s: watchdog at cycle %0d", Name, cycle);
    end

    // restart both sides after a mismatch, so that the tie pointers agree again
    if (!matched) begin
      apply_reset();
    end else if (take_it && valid != '0) begin
      model_last = expected;
    end
  endtask

  // Make candidate cand the last winner
  task automatic set_last(int cand);
    logic [NumCand-1:0] only;
    only          = '0;
    only[cand]    = 1'b1;
    arrival[cand] = now;
    pick(only, 1'b1);
  endtask

  function automatic logic [NumCand-1:0] random_valid();
    logic [NumCand-1:0] valid;
    int percent = ($urandom_range(3) == 0) ? 100 : $urandom_range(20, 90);
    for (int i = 0; i < int'(NumCand); i++) begin
      valid[i] = ($urandom_range(99) < percent);
    end
    return valid;
  endfunction

  // Random sets: within half, with ties, exactly half and beyond half apart
  task automatic phase_random(int count_picks);
    $display("%s: %0d random picks", Name, count_picks);
    for (int k = 0; k < count_picks; k++) begin
      logic [NumCand-1:0] valid;
      int shape;
      valid = random_valid();
      shape = $urandom_range(9);
      now += $urandom_range(int'(Half / 2));

      // draw each candidate's age
      for (int i = 0; i < int'(NumCand); i++) begin
        case (shape)
          0, 1, 2, 3: arrival[i] = now - $urandom_range(int'(Half) - 1);
          4: arrival[i] = now - $urandom_range(3);
          5, 6: arrival[i] = now - $urandom_range(int'(Half));
          default: arrival[i] = now - $urandom_range(4 * int'(Range) - 1);
        endcase
      end

      // place one pair exactly half apart
      if (shape == 5 || shape == 6) begin
        int older_cand;
        int younger_cand;
        older_cand            = $urandom_range(NumCand - 1);
        younger_cand          = (older_cand + 1 + $urandom_range(NumCand - 2)) % int'(NumCand);
        arrival[older_cand]   = now - Half;
        arrival[younger_cand] = now;
        valid[older_cand]     = 1'b1;
        valid[younger_cand]   = 1'b1;
      end

      pick(valid, $urandom_range(3) != 0);
      if (k % 20000 == 19999) begin
        $display("%s: random pick %0d, %0d errors", Name, k + 1, errors);
      end
    end
  endtask

  // Two candidates at every distance from zero to twice the range, the last winner moving
  task automatic phase_pairs();
    $display("%s: candidate pairs at every distance up to %0d", Name, 2 * Range);
    for (int a = 0; a < int'(NumCand); a++) begin
      for (int b = 0; b < int'(NumCand); b++) begin
        if (a != b) begin
          for (longint distance = 0; distance < 2 * Range; distance++) begin
            logic [NumCand-1:0] valid;
            valid = '0;
            set_last((a + b + int'(distance)) % int'(NumCand));
            now += $urandom_range(int'(Range) - 1);
            valid[a]   = 1'b1;
            valid[b]   = 1'b1;
            arrival[a] = now - distance;
            arrival[b] = now;
            pick(valid, $urandom_range(1) != 0);
          end
        end
      end
    end
  endtask

  // Pairs exactly half apart in both index orders after every last winner
  task automatic phase_half();
    $display("%s: pairs exactly half the range apart after every last winner", Name);
    for (int a = 0; a < int'(NumCand); a++) begin
      for (int b = 0; b < int'(NumCand); b++) begin
        for (int last = 0; last < int'(NumCand); last++) begin
          if (a != b) begin
            logic [NumCand-1:0] valid;
            valid = '0;
            set_last(last);
            now += $urandom_range(int'(Range) - 1);
            valid[a]   = 1'b1;
            valid[b]   = 1'b1;
            arrival[a] = now - Half;
            arrival[b] = now;
            pick(valid, 1'b0);
          end
        end
      end
    end
  endtask

  // Three candidates a third of the range apart, each older than the next, so none beats all
  task automatic phase_cycles();
    $display("%s: three candidates a third of the range apart", Name);
    for (int a = 0; a < int'(NumCand); a++) begin
      for (int b = 0; b < int'(NumCand); b++) begin
        for (int c = 0; c < int'(NumCand); c++) begin
          if (a != b && b != c && a != c) begin
            logic [NumCand-1:0] valid;
            valid = '0;
            now += $urandom_range(int'(Range) - 1);
            valid[a]   = 1'b1;
            valid[b]   = 1'b1;
            valid[c]   = 1'b1;
            arrival[a] = now - 2 * (Range / 3);
            arrival[b] = now - Range / 3;
            arrival[c] = now;
            pick(valid, $urandom_range(1) != 0);
          end
        end
      end
    end
  endtask

  // Every candidate on one stamp, taken in turn
  task automatic phase_ties();
    $display("%s: every candidate on one stamp", Name);
    for (int k = 0; k < 4 * int'(NumCand); k++) begin
      now += $urandom_range(int'(Range) - 1);
      for (int i = 0; i < int'(NumCand); i++) begin
        arrival[i] = now - Range * $urandom_range(1);
      end
      pick('1, 1'b1);
    end
  endtask

  initial begin
    done    = 1'b0;
    rst_n   = 1'b0;
    cycle   = 0;
    picks   = 0;
    checked = 0;
    errors  = 0;
    now     = 8 * Range;
    for (int c = 0; c < NumClasses; c++) begin
      class_count[c]  = 0;
      class_errors[c] = 0;
    end
    for (int i = 0; i < int'(NumCand); i++) begin
      arrival[i] = now;
    end
    wait (start);
    $display("%s: starting, %0d candidates in %0d sets, %0d-bit stamps (range %0d, half %0d)",
             Name, NumCand, NumSets, StampBits, Range, Half);
    apply_reset();

    phase_ties();
    phase_half();
    phase_cycles();
    phase_pairs();
    phase_random(RandomPicks);
    apply_reset();
    phase_random(RandomPicks / 10);

    // Report every class and fail on a class never reached
    $display("%s: %0d picks, %0d checked, the stamp wrapped %0d times", Name, picks, checked,
             now / Range);
    for (int c = 0; c < NumClasses; c++) begin
      if (c == BeyondSetPick && NumSets == 1) begin
        $display("%s: %-58s cannot occur with one set", Name, ClassName[c]);
      end else if (c >= PairBelowHalf) begin
        $display("%s: %-58s %8d hit", Name, ClassName[c], class_count[c]);
      end else begin
        $display("%s: %-58s %8d hit, %0d wrong", Name, ClassName[c], class_count[c],
                 class_errors[c]);
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (class_count[c] == 0 && !(c == BeyondSetPick && NumSets == 1)) begin
        $fatal(1, "%s: class never reached: %s", Name, ClassName[c]);
      end
    end
    if (errors != 0) begin
      $fatal(1, "%s: %0d picks differ from the reference", Name, errors);
    end
    done = 1'b1;
  end

endmodule

// Square-root primitive unit test

// One configuration of the primitive with its own stimulus and checks
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module tb_szb_sqrt_lane #(
    parameter int unsigned RootWidth    = 8,
    parameter int unsigned TagWidth     = 1,
    parameter int unsigned BitsPerStage = 1,
    parameter int unsigned Inputs       = 4000,
    parameter int unsigned Seed         = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned checked_o,
    output int unsigned errors_o
);

  localparam int unsigned InWidth = 2 * RootWidth;
  localparam int unsigned Latency = (RootWidth + BitsPerStage - 1) / BitsPerStage;

  typedef struct {
    longint unsigned root;
    longint unsigned tag;
    longint unsigned due;
  } expect_t;

  logic                 valid;
  logic [  InWidth-1:0] radicand;
  logic [ TagWidth-1:0] tag;
  logic                 busy;
  logic                 root_valid;
  logic [RootWidth-1:0] root;
  logic [ TagWidth-1:0] root_tag;

  szb_sqrt #(
      .RootWidth   (RootWidth),
      .TagWidth    (TagWidth),
      .BitsPerStage(BitsPerStage)
  ) dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid),
      .radicand_i(radicand),
      .tag_i     (tag),
      .busy_o    (busy),
      .valid_o   (root_valid),
      .root_o    (root),
      .tag_o     (root_tag)
  );

  expect_t         pending   [$];
  longint unsigned cycle = 0;
  int unsigned     sent = 0;
  int unsigned     checked = 0;
  int unsigned     errors = 0;
  logic            done = 1'b0;
  longint unsigned state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(Seed);

  assign done_o    = done;
  assign checked_o = checked;
  assign errors_o  = errors;

  // Reference floor root from the double-precision root, corrected by whole steps
  function automatic longint unsigned floor_root(longint unsigned value);
    longint unsigned guess;
    guess = longint'($floor($sqrt(real'(value))));
    while (guess * guess > value) guess--;
    while ((guess + 1) * (guess + 1) <= value) guess++;
    return guess;
  endfunction

  function automatic longint unsigned mask(longint unsigned value);
    return value & ((64'd1 << InWidth) - 1);
  endfunction

  // Draw from a xorshift generator of the lane's own
  function automatic longint unsigned random_word();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  // Radicands at the edges, then squares and their neighbours, then random values
  function automatic longint unsigned pick(int unsigned index);
    longint unsigned top_root;
    longint unsigned base;
    top_root = (64'd1 << RootWidth) - 1;
    case (index)
      0: return 0;
      1: return 1;
      2: return 2;
      3: return 3;
      4: return mask(64'hFFFF_FFFF_FFFF_FFFF);
      5: return top_root * top_root;
      6: return top_root * top_root - 1;
      default: ;
    endcase
    if (index % 4 == 0) begin
      base = random_word() % (top_root + 1);
      return mask(base * base + random_word() % 3 - 1);
    end
    return mask(random_word() >> (random_word() % 64'(InWidth)));
  endfunction

  // Drive a valid pattern with gaps and back-to-back runs
  always @(posedge clk_i or negedge rst_ni) begin
    longint unsigned value;
    if (!rst_ni) begin
      valid    <= 1'b0;
      radicand <= '0;
      tag      <= '0;
    end else begin
      cycle <= cycle + 1;
      valid <= 1'b0;
      if (sent < Inputs && random_word() % 4 != 0) begin
        value = pick(sent);
        valid    <= 1'b1;
        radicand <= InWidth'(value);
        tag      <= TagWidth'(sent);
        pending.push_back('{floor_root(value), 64'(TagWidth'(sent)), cycle + 1 + 64'(Latency)});
        sent <= sent + 1;
      end
    end
  end

  // Check every root with its tag and latency, and the busy flag
  always @(negedge clk_i) begin
    expect_t head;
    logic busy_expected;
    if (rst_ni) begin
      busy_expected = pending.size() != 0 && pending[0].due <= cycle + 64'(Latency) - 1;
      checked++;
      if (busy != busy_expected) begin
        errors++;
        if (errors <= 5) begin
          $display("sqrt: ERROR RootWidth %0d: busy %0d at cycle %0d with %0d pending", RootWidth,
                   busy, cycle, pending.size());
        end
      end

      if (root_valid) begin
        checked++;
        if (pending.size() == 0) begin
          errors++;
          $display("sqrt: ERROR RootWidth %0d: root without an input", RootWidth);
        end else begin
          head = pending.pop_front();
          if (64'(root) != head.root || 64'(root_tag) != head.tag || cycle != head.due) begin
            errors++;
            if (errors <= 5) begin
              $display(
                  "sqrt: ERROR RootWidth %0d BitsPerStage %0d: root %0d tag %0d at cycle %0d, expected %0d tag %0d at %0d",
                  RootWidth, BitsPerStage, root, root_tag, cycle, head.root, head.tag, head.due);
            end
          end
        end
      end else if (pending.size() != 0 && pending[0].due <= cycle) begin
        errors++;
        $display("sqrt: ERROR RootWidth %0d: root due at cycle %0d missing", RootWidth,
                 pending[0].due);
        void'(pending.pop_front());
      end

      done = sent == Inputs && pending.size() == 0;
    end
  end

endmodule

module tb_szb_sqrt;

  localparam string UnitName = "sqrt";
  localparam int UnitErrorsShown = 10;
  localparam int Lanes = 5;
  localparam int unsigned WatchdogCycles = 200000;

  `include "szb_unit_check.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Lanes-1:0] done;
  int unsigned lane_checked[Lanes];
  int unsigned lane_errors[Lanes];

  always #5 clk = ~clk;

  // Delay generator and validator widths, then grouped steps
  tb_szb_sqrt_lane #(
      .RootWidth   (27),
      .TagWidth    (1),
      .BitsPerStage(1),
      .Seed        (11)
  ) u_dgen (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .done_o   (done[0]),
      .checked_o(lane_checked[0]),
      .errors_o (lane_errors[0])
  );

  tb_szb_sqrt_lane #(
      .RootWidth   (24),
      .TagWidth    (61),
      .BitsPerStage(1),
      .Seed        (23)
  ) u_valid (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .done_o   (done[1]),
      .checked_o(lane_checked[1]),
      .errors_o (lane_errors[1])
  );

  tb_szb_sqrt_lane #(
      .RootWidth   (24),
      .TagWidth    (6),
      .BitsPerStage(3),
      .Seed        (37)
  ) u_three (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .done_o   (done[2]),
      .checked_o(lane_checked[2]),
      .errors_o (lane_errors[2])
  );

  tb_szb_sqrt_lane #(
      .RootWidth   (20),
      .TagWidth    (4),
      .BitsPerStage(7),
      .Seed        (41)
  ) u_uneven (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .done_o   (done[3]),
      .checked_o(lane_checked[3]),
      .errors_o (lane_errors[3])
  );

  tb_szb_sqrt_lane #(
      .RootWidth   (6),
      .TagWidth    (2),
      .BitsPerStage(6),
      .Seed        (53)
  ) u_single (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .done_o   (done[4]),
      .checked_o(lane_checked[4]),
      .errors_o (lane_errors[4])
  );

  // Release reset, wait for every lane and give the verdict
  initial begin
    longint total;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("sqrt: running %0d configurations", Lanes);
    fork
      begin
        wait (&done);
      end
      begin
        repeat (WatchdogCycles) @(posedge clk);
        check_abort("watchdog: the lanes did not finish");
      end
    join_any
    repeat (2) @(posedge clk);
    total = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      $display("sqrt: lane %0d, %0d checks, %0d errors", lane, lane_checked[lane],
               lane_errors[lane]);
      total += longint'(lane_checked[lane]);
      errors += lane_errors[lane];
    end
    check_verdict(total);
  end

endmodule

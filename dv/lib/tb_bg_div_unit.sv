// One bg_div configuration, checked by the defining identity num * 2^FRAC_W = quo * den + rem
// with rem < den, and by the zero-denominator and overflow rules
module tb_bg_div_unit #(
    parameter int unsigned NUM_W   = 32,
    parameter int unsigned DEN_W   = 32,
    parameter int unsigned QUO_W   = 32,
    parameter int unsigned FRAC_W  = 0,
    parameter int unsigned RESULTS = 3000,
    parameter logic [31:0] SEED    = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned interval_checks_o,
    output int unsigned latency_checks_o,
    output int unsigned zeros_o,
    output int unsigned overflows_o
);
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_div";
  localparam int unsigned WideW = 192;

  typedef logic [15:0] tag_t;
  typedef logic [WideW-1:0] wide_t;

  typedef struct {
    wide_t  num;
    wide_t  den;
    tag_t   tag;
    longint accept_cycle;
  } item_t;

  logic             req_valid;
  logic             req_ready;
  logic [NUM_W-1:0] req_num;
  logic [DEN_W-1:0] req_den;
  tag_t             req_tag;
  logic             rsp_valid;
  logic             rsp_ready;
  logic [QUO_W-1:0] rsp_quo;
  logic [DEN_W-1:0] rsp_rem;
  logic             rsp_div_zero;
  logic             rsp_overflow;
  tag_t             rsp_tag;

  bg_div #(
      .NUM_W (NUM_W),
      .DEN_W (DEN_W),
      .QUO_W (QUO_W),
      .FRAC_W(FRAC_W),
      .TAG_T (tag_t)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_num_i     (req_num),
      .req_den_i     (req_den),
      .req_tag_i     (req_tag),
      .rsp_valid_o   (rsp_valid),
      .rsp_ready_i   (rsp_ready),
      .rsp_quo_o     (rsp_quo),
      .rsp_rem_o     (rsp_rem),
      .rsp_div_zero_o(rsp_div_zero),
      .rsp_overflow_o(rsp_overflow),
      .rsp_tag_o     (rsp_tag)
  );

  int unsigned zeros;
  int unsigned overflows;

  // Checks in wide arithmetic, by multiplication only
  function automatic void check(item_t item);
    wide_t dividend = item.num << FRAC_W;
    wide_t quo = wide_t'(rsp_quo);
    wide_t rem = wide_t'(rsp_rem);
    wide_t ones = (wide_t'(1) << QUO_W) - 1;
    string operands = $sformatf(
        "%0d/%0d/%0d/%0d: %0d / %0d", NUM_W, DEN_W, QUO_W, FRAC_W, item.num, item.den
    );
    if (rsp_tag != item.tag)
      bg_fail(Test, $sformatf("%s: tag %0d, expected %0d", operands, rsp_tag, item.tag));
    if (item.den == '0) begin
      if (!rsp_div_zero || rsp_overflow || quo != ones || rem != '0) begin
        bg_fail(Test, $sformatf(
                "%s: zero denominator gave flags %b%b quo %h rem %h",
                operands,
                rsp_div_zero,
                rsp_overflow,
                rsp_quo,
                rsp_rem
                ));
      end
      zeros++;
    end else if (dividend >= (item.den << QUO_W)) begin
      if (rsp_div_zero || !rsp_overflow || quo != ones || rem != '0) begin
        bg_fail(Test, $sformatf(
                "%s: overflow gave flags %b%b quo %h rem %h",
                operands,
                rsp_div_zero,
                rsp_overflow,
                rsp_quo,
                rsp_rem
                ));
      end
      overflows++;
    end else begin
      if (rsp_div_zero || rsp_overflow || quo * item.den + rem != dividend || rem >= item.den) begin
        bg_fail(
            Test, $sformatf(
            "%s: flags %b%b quo %0d rem %0d", operands, rsp_div_zero, rsp_overflow, rsp_quo, rsp_rem
            ));
      end
    end
  endfunction

  // Operands: zero, one, small, all ones, random, and numerators just under the denominator
  bg_rng rng;

  function automatic wide_t pick_operand(int unsigned width);
    wide_t mask = (wide_t'(1) << width) - 1;
    case (rng.below(
        8
    ))
      0: return '0;
      1: return wide_t'(1);
      2: return wide_t'(rng.below(16));
      3: return mask;
      default: return wide_t'({rng.next64(), rng.next64()}) & mask;
    endcase
  endfunction

  // Driver, scoreboard, and the interval and latency checks at full rate
  item_t       pending         [$];
  item_t       next_item;
  longint      cycle;
  longint      last_accept;
  longint      valid_run;
  longint      ready_run;
  bit          response_seen;
  int unsigned results;
  int unsigned interval_checks;
  int unsigned latency_checks;
  int unsigned in_percent;
  int unsigned out_percent;
  int unsigned phase_left;
  tag_t        next_tag;

  assign done_o = results >= RESULTS;
  assign interval_checks_o = interval_checks;
  assign latency_checks_o = latency_checks;
  assign zeros_o = zeros;
  assign overflows_o = overflows;

  function automatic void new_request();
    next_item.den = pick_operand(DEN_W);
    if (rng.chance(40)) begin
      // Below the denominator scaled to the quotient range, so the quotient fits
      wide_t scale = wide_t'(rng.next64());
      wide_t limit = (next_item.den << QUO_W) >> FRAC_W;
      next_item.num = ((limit * scale) >> 64) & ((wide_t'(1) << NUM_W) - 1);
    end else begin
      next_item.num = pick_operand(NUM_W);
    end
    next_item.tag = next_tag;
    next_tag++;
  endfunction

  initial begin
    rng = new(SEED);
    results = 0;
    interval_checks = 0;
    latency_checks = 0;
    zeros = 0;
    overflows = 0;
    cycle = 0;
    phase_left = 0;
    next_tag = '0;
    req_valid = 1'b0;
    rsp_ready = 1'b0;
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        req_valid <= 1'b0;
        rsp_ready <= 1'b0;
        pending.delete();
        response_seen = 0;
        valid_run = 0;
        ready_run = 0;
        last_accept = -1000;
      end else begin
        cycle++;

        // Response side: fixed latency when the output was never stalled, then check
        if (rsp_valid) begin
          if (pending.size() == 0) bg_fail(Test, "response without a request");
          if (!response_seen) begin
            automatic longint latency = cycle - pending[0].accept_cycle;
            response_seen = 1;
            if (latency < longint'(QUO_W) + 2) bg_fail(Test, $sformatf("latency %0d", latency));
            if (ready_run >= latency && latency != longint'(QUO_W) + 2) begin
              bg_fail(Test, $sformatf("latency %0d with the output free", latency));
            end
            if (ready_run >= latency) latency_checks++;
          end
          if (rsp_ready) begin
            check(pending.pop_front());
            results++;
            response_seen = 0;
          end
        end

        // Request side: an accepted request goes to the scoreboard
        valid_run = req_valid ? valid_run + 1 : 0;
        ready_run = rsp_ready ? ready_run + 1 : 0;
        if (req_valid && req_ready) begin
          automatic longint interval = cycle - last_accept;
          if (interval < longint'(QUO_W) + 1) begin
            bg_fail(Test, $sformatf("accept interval %0d", interval));
          end
          if (valid_run > interval && ready_run > interval) begin
            if (interval != longint'(QUO_W) + 1) begin
              bg_fail(Test, $sformatf("accept interval %0d at full rate", interval));
            end
            interval_checks++;
          end
          next_item.accept_cycle = cycle;
          pending.push_back(next_item);
          last_accept = cycle;
        end

        // Traffic phases: each side 20, 60 or 100 percent active
        if (phase_left == 0) begin
          phase_left  = 200;
          in_percent  = rng.chance(50) ? 100 : rng.chance(50) ? 60 : 20;
          out_percent = rng.chance(50) ? 100 : rng.chance(50) ? 60 : 20;
        end
        phase_left--;

        if (!(req_valid && !req_ready)) begin
          new_request();
          req_valid <= rng.chance(in_percent);
        end
        req_num   <= NUM_W'(next_item.num);
        req_den   <= DEN_W'(next_item.den);
        req_tag   <= next_item.tag;
        rsp_ready <= rng.chance(out_percent);
      end
    end
  end

endmodule

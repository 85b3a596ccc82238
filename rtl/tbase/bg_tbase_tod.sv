// Time-of-day accumulator with load, step and slew, and its delayed visible copy.
// The accumulator adds one addend per cycle (increment plus any step) with the nanosecond wrap
// resolved by four parallel candidates, so a step of up to a second in either direction still
// completes in one cycle. The visible time is the accumulator delayed by BG_TB_LEAD registers,
// which gives the PPS logic its look-ahead.
module bg_tbase_tod #(
    parameter type cmd_t = bg_pkg::bg_tb_cmd_t,
    parameter type stat_t = bg_pkg::bg_tb_stat_t,
    localparam int unsigned FracW = 32
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cmd_t                         cmd_i,
    output stat_t                        stat_o,
    output logic  [bg_pkg::BG_SEC_W-1:0] acc_sec_o,
    output logic  [ bg_pkg::BG_NS_W-1:0] acc_ns_o,
    output logic  [           FracW-1:0] acc_frac_o,
    output logic  [bg_pkg::BG_INC_W-1:0] acc_inc_o
);

  import bg_pkg::*;

  localparam int unsigned AddW = 64;
  localparam int unsigned SumW = 34;
  localparam int unsigned Lead = BG_TB_LEAD;
  localparam logic signed [SumW-1:0] NsPerSec = SumW'(BG_NS_PER_S);

  typedef struct packed {
    bg_time_t            now;
    logic [BG_INC_W-1:0] inc;
    logic                slew_active;
    logic                stepped;
  } view_t;

  // Increment and slew state
  logic [BG_INC_W-1:0] inc_q;
  logic [BG_INC_W-1:0] inc_d;
  logic [BG_INC_W-1:0] slew_inc_q;
  logic [BG_INC_W-1:0] slew_inc_d;
  logic [31:0] slew_left_q;
  logic [31:0] slew_left_d;
  logic slew_stop;
  logic slew_on_d;
  logic [BG_INC_W-1:0] run_inc_d;
  logic [BG_INC_W-1:0] run_inc_q;
  logic run_slew_q;
  logic step_take;
  logic signed [AddW-1:0] step_scaled;
  logic signed [AddW-1:0] add_d;
  logic signed [AddW-1:0] add_q;
  logic load_q;
  bg_time_t load_time_q;
  logic event_q;

  assign slew_stop = cmd_i.slew_stop || (cmd_i.slew && (cmd_i.slew_cycles == '0));
  assign inc_d = cmd_i.inc_set ? cmd_i.inc : inc_q;
  assign slew_inc_d = (cmd_i.slew && !slew_stop) ? cmd_i.slew_inc : slew_inc_q;

  always_comb begin
    if (slew_stop) begin
      slew_left_d = '0;
      slew_on_d   = 1'b0;
    end else if (cmd_i.slew) begin
      slew_left_d = cmd_i.slew_cycles;
      slew_on_d   = 1'b1;
    end else begin
      slew_left_d = (slew_left_q != '0) ? slew_left_q - 1'b1 : '0;
      slew_on_d   = slew_left_q[31:1] != '0;
    end
  end

  assign run_inc_d = slew_on_d ? slew_inc_d : inc_d;
  assign step_take = cmd_i.step && !cmd_i.load;
  assign step_scaled = {cmd_i.step_val, 16'h0};
  assign add_d = $signed({16'h0, run_inc_d}) + (step_take ? step_scaled : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q       <= BG_INC_RESET;
      slew_inc_q  <= '0;
      slew_left_q <= '0;
      run_inc_q   <= BG_INC_RESET;
      run_slew_q  <= 1'b0;
      add_q       <= $signed({16'h0, BG_INC_RESET});
      load_q      <= 1'b0;
      load_time_q <= '0;
      event_q     <= 1'b0;
    end else begin
      inc_q       <= inc_d;
      slew_inc_q  <= slew_inc_d;
      slew_left_q <= slew_left_d;
      run_inc_q   <= run_inc_d;
      run_slew_q  <= slew_on_d;
      add_q       <= add_d;
      load_q      <= cmd_i.load;
      if (cmd_i.load) begin
        load_time_q <= cmd_i.load_time;
      end
      event_q <= cmd_i.load || cmd_i.step || (cmd_i.slew && !slew_stop);
    end
  end

  // Accumulator
  logic [BG_SEC_W-1:0] sec_q;
  logic [BG_NS_W-1:0] ns_q;
  logic [FracW-1:0] frac_q;
  logic signed [BG_NS_W-1:0] add_ns;
  logic [FracW-1:0] add_frac;
  logic [FracW:0] frac_sum;
  logic signed [SumW-1:0] ns_base;
  logic signed [SumW-1:0] ns_minus2;
  logic signed [SumW-1:0] ns_minus1;
  logic signed [SumW-1:0] ns_plus0;
  logic signed [SumW-1:0] ns_plus1;
  logic [BG_SEC_W-1:0] sec_next;
  logic [BG_NS_W-1:0] ns_next;

  assign add_ns = add_q[AddW-1:FracW];
  assign add_frac = add_q[FracW-1:0];
  assign frac_sum = {1'b0, frac_q} + {1'b0, add_frac};
  assign ns_base = $signed({2'b00, ns_q}) + SumW'(add_ns) + $signed({33'h0, frac_sum[FracW]});

  // Wrap candidates
  assign ns_minus2 = ns_base - 2 * NsPerSec;
  assign ns_minus1 = ns_base - NsPerSec;
  assign ns_plus0 = ns_base;
  assign ns_plus1 = ns_base + NsPerSec;

  // The chosen candidate always lies in 0 .. 2^32 - 1
  logic unused_plus1_top;
  assign unused_plus1_top = ^ns_plus1[SumW-1:BG_NS_W];

  always_comb begin
    if (!ns_minus2[SumW-1]) begin
      ns_next  = ns_minus2[BG_NS_W-1:0];
      sec_next = sec_q + BG_SEC_W'(2);
    end else if (!ns_minus1[SumW-1]) begin
      ns_next  = ns_minus1[BG_NS_W-1:0];
      sec_next = sec_q + 1'b1;
    end else if (!ns_plus0[SumW-1]) begin
      ns_next  = ns_plus0[BG_NS_W-1:0];
      sec_next = sec_q;
    end else begin
      ns_next  = ns_plus1[BG_NS_W-1:0];
      sec_next = sec_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q  <= '0;
      ns_q   <= '0;
      frac_q <= '0;
    end else if (load_q) begin
      sec_q  <= load_time_q.sec;
      ns_q   <= load_time_q.ns;
      frac_q <= {load_time_q.frac, 16'h0};
    end else begin
      sec_q  <= sec_next;
      ns_q   <= ns_next;
      frac_q <= frac_sum[FracW-1:0];
    end
  end

  assign acc_sec_o  = sec_q;
  assign acc_ns_o   = ns_q;
  assign acc_frac_o = frac_q;
  assign acc_inc_o  = run_inc_q;

  // Visible copy
  view_t view_q  [Lead];
  view_t view_in;

  assign view_in = '{
          now: '{sec: sec_q, ns: ns_q, frac: frac_q[FracW-1-:BG_TFRAC_W]},
          inc: run_inc_q,
          slew_active: run_slew_q,
          stepped: event_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Lead; i++) begin
        view_q[i] <= '{now: '0, inc: BG_INC_RESET, slew_active: 1'b0, stepped: 1'b0};
      end
    end else begin
      view_q[0] <= view_in;
      for (int i = 1; i < Lead; i++) begin
        view_q[i] <= view_q[i-1];
      end
    end
  end

  always_comb begin
    stat_o             = '0;
    stat_o.now         = view_q[Lead-1].now;
    stat_o.inc         = view_q[Lead-1].inc;
    stat_o.slew_active = view_q[Lead-1].slew_active;
    stat_o.stepped     = view_q[Lead-1].stepped;
  end

`ifndef SYNTHESIS
  // With legal operands the nanoseconds stay below one second
  property p_ns_range;
    @(posedge clk_i) disable iff (!rst_ni) !load_q |=> ns_q < BG_NS_PER_S || $past(
        ns_q >= BG_NS_PER_S
    );
  endproperty
  a_ns_range :
  assert property (p_ns_range)
  else $error("time of day left the nanosecond range");
`endif

endmodule

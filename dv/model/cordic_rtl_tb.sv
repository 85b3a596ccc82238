// Library CORDIC driven from a vector file, results written for the model comparison
module cordic_rtl_tb;
  parameter int IN_W = 16;
  parameter int ANGLE_W = 16;
  parameter int ITER = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic req_valid;
  logic req_ready;
  logic rotate;
  logic rsp_valid;
  logic zero;
  logic signed [IN_W-1:0] x;
  logic signed [IN_W-1:0] y;
  logic [ANGLE_W-1:0] angle;
  logic [ANGLE_W-1:0] rsp_angle;
  logic signed [IN_W+1:0] rsp_x;
  logic signed [IN_W+1:0] rsp_y;

  bg_cordic #(
      .IN_W(IN_W),
      .ANGLE_W(ANGLE_W),
      .ITER(ITER)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_rotate_i(rotate),
      .req_x_i(x),
      .req_y_i(y),
      .req_angle_i(angle),
      .req_tag_i(1'b0),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(1'b1),
      .rsp_x_o(rsp_x),
      .rsp_y_o(rsp_y),
      .rsp_angle_o(rsp_angle),
      .rsp_zero_o(zero),
      .rsp_tag_o()
  );

  string  in_name;
  string  out_name;
  integer fin;
  integer fout;
  integer got;
  integer vrot;
  integer vx;
  integer vy;
  integer vangle;
  integer wait_cycles;

  initial begin
    if (!$value$plusargs("in=%s", in_name)) in_name = "in.txt";
    if (!$value$plusargs("out=%s", out_name)) out_name = "out.txt";
    fin = $fopen(in_name, "r");
    fout = $fopen(out_name, "w");
    req_valid = 1'b0;
    rotate = 1'b0;
    x = '0;
    y = '0;
    angle = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    while (!$feof(
        fin
    )) begin
      got = $fscanf(fin, "%d %d %d %d\n", vrot, vx, vy, vangle);
      if (got != 4) break;
      @(negedge clk);
      rotate = vrot[0];
      x = vx;
      y = vy;
      angle = vangle;
      req_valid = 1'b1;
      do @(posedge clk); while (!req_ready);
      @(negedge clk);
      req_valid   = 1'b0;
      wait_cycles = 0;
      do begin
        @(posedge clk);
        wait_cycles++;
        if (wait_cycles > 200) begin
          $display("FAIL model_cordic_rtl: no response within 200 cycles");
          $finish;
        end
      end while (!rsp_valid);
      $fwrite(fout, "%0d %0d %0d %0d\n", rsp_x, rsp_y, rsp_angle, zero);
    end
    $fclose(fout);
    $finish;
  end
endmodule

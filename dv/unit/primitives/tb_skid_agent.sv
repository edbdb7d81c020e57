// Random valid and ready on lbg_skid against a queue model
module tb_skid_agent #(
    parameter int unsigned Width  = 32,
    parameter int unsigned Cycles = 20000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    output logic done,
    output int   errors
);

  localparam int unsigned PhaseCycles = 300;
  localparam int unsigned WarmupCycles = 4;

  logic                    in_valid;
  logic                    in_ready;
  logic        [Width-1:0] in_data;
  logic                    out_valid;
  logic                    out_ready;
  logic        [Width-1:0] out_data;

  logic        [Width-1:0] model         [$];
  int unsigned             cycle;
  int unsigned             phase_cycle;
  int unsigned             valid_percent;
  int unsigned             ready_percent;
  int unsigned             beats;

  lbg_skid #(
      .Width(Width)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  task automatic report(input string what);
    errors++;
    if (errors <= 10) begin
      $display("%m: cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    beats  = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      out_ready <= 1'b0;
      done <= 1'b0;
      model.delete();
      phase_cycle   <= 0;
      valid_percent <= 50;
      ready_percent <= 50;
    end else if (!enable) begin
      in_valid <= 1'b0;
      out_ready <= 1'b0;
      done <= 1'b1;
    end else if (!done) begin
      cycle <= cycle + 1;

      // Transfers of this clock
      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          report("output beat with nothing sent");
        end else begin
          if (out_data != model[0]) begin
            report($sformatf("out_data %h, expected %h", out_data, model[0]));
          end
          void'(model.pop_front());
        end
        beats <= beats + 1;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
      if (model.size() > 2) begin
        report($sformatf("%0d beats inside a two-entry buffer", model.size()));
      end

      // Full rate passes every beat
      if (valid_percent == 100 && ready_percent == 100 && phase_cycle > WarmupCycles &&
          !in_ready) begin
        report("in_ready low at full rate");
      end

      if (phase_cycle == PhaseCycles) begin
        phase_cycle <= 0;
        case ($urandom_range(
            3
        ))
          0: begin
            valid_percent <= 100;
            ready_percent <= 100;
          end
          1: begin
            valid_percent <= 100;
            ready_percent <= 20;
          end
          default: begin
            valid_percent <= $urandom_range(100);
            ready_percent <= $urandom_range(100);
          end
        endcase
      end else begin
        phase_cycle <= phase_cycle + 1;
      end

      // A source holds its beat until it is taken
      if (!in_valid || in_ready) begin
        in_valid <= $urandom_range(99) < valid_percent;
        in_data  <= Width'($urandom());
      end
      out_ready <= $urandom_range(99) < ready_percent;

      if (cycle >= Cycles) begin
        done <= 1'b1;
        $display("%m: %0d beats, %0d errors", beats, errors);
      end
    end
  end

endmodule

// Random push and pop traffic on one lbg_fifo against a queue model
module tb_fifo_agent #(
    parameter int unsigned Depth  = 256,
    parameter int unsigned Width  = 64,
    parameter int unsigned Cycles = 20000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    output logic done,
    output int   errors
);

  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned WarmupCycles = 8;
  localparam int unsigned ClearPeriod = 3000;

  logic                         clear;
  logic                         push_want;
  logic                         pop_want;
  logic                         push;
  logic                         pop;
  logic        [     Width-1:0] push_data;
  logic                         full;
  logic        [     Width-1:0] pop_data;
  logic                         empty;
  logic        [LevelWidth-1:0] level;

  logic        [     Width-1:0] model        [$];
  int unsigned                  cycle;
  int unsigned                  phase_cycle;
  int unsigned                  push_percent;
  int unsigned                  pop_percent;
  int unsigned                  pops;
  int unsigned                  settle;

  lbg_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .level    (level)
  );

  // A well-behaved user never pushes into full or pops from empty
  assign push = push_want && !full;
  assign pop  = pop_want && !empty;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  task automatic report(input string what);
    errors++;
    if (errors <= 10) begin
      $display("%m: cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    pops   = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear <= 1'b0;
      push_want <= 1'b0;
      pop_want <= 1'b0;
      done <= 1'b0;
      model.delete();
      phase_cycle <= 0;
      settle <= 0;
      push_percent <= 50;
      pop_percent <= 50;
    end else if (!enable) begin
      push_want <= 1'b0;
      pop_want <= 1'b0;
      clear <= 1'b0;
      done <= 1'b1;
    end else if (!done) begin
      cycle <= cycle + 1;

      // Outputs against the model before this clock's transfers
      if (level != LevelWidth'(model.size())) begin
        report($sformatf("level %0d, model holds %0d", level, model.size()));
      end
      if (full != (model.size() == Depth)) begin
        report($sformatf("full %0d with %0d entries", full, model.size()));
      end
      if (!empty && model.size() == 0) begin
        report("not empty with no entries");
      end else if (!empty && pop_data != model[0]) begin
        report($sformatf("head %h, expected %h", pop_data, model[0]));
      end

      // Transfers of this clock
      if (clear) begin
        model.delete();
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops <= pops + 1;
        end
        if (push) begin
          model.push_back(push_data);
        end
      end

      // Full rate must never starve once the FIFO has filled
      if (push_percent == 100 && pop_percent == 100 && settle > WarmupCycles && empty) begin
        report("starved at full rate");
      end
      settle <= (clear || phase_cycle == PhaseCycles) ? 0 : settle + 1;

      // Next stimulus
      if (phase_cycle == PhaseCycles) begin
        phase_cycle <= 0;
        case ($urandom_range(
            4
        ))
          0: begin
            push_percent <= 90;
            pop_percent  <= 10;
          end
          1: begin
            push_percent <= 10;
            pop_percent  <= 90;
          end
          2: begin
            push_percent <= 100;
            pop_percent  <= 100;
          end
          3: begin
            push_percent <= 100;
            pop_percent  <= 0;
          end
          default: begin
            push_percent <= $urandom_range(100);
            pop_percent  <= $urandom_range(100);
          end
        endcase
      end else begin
        phase_cycle <= phase_cycle + 1;
      end
      push_want <= $urandom_range(99) < push_percent;
      pop_want <= $urandom_range(99) < pop_percent;
      push_data <= random_word();
      clear <= ($urandom_range(ClearPeriod - 1) == 0);

      if (cycle >= Cycles) begin
        done <= 1'b1;
        $display("%m: %0d pops, %0d errors", pops, errors);
      end
    end
  end

endmodule

#include <cstdio>
#include <cstdlib>
#include <ctime>

#include "Vtop.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const long cycles = argc > 1 ? std::atol(argv[1]) : 40000;
  const bool samples = argc > 2 && std::atoi(argv[2]) != 0;
  VerilatedContext context;
  context.randReset(2);
  Vtop top{&context};

  // RESET
  top.clk_i = 0;
  top.rst_ni = 0;
  top.m_axis_data_tready = 1;
  top.m_axis_report_tready = 1;
  for (int edge = 0; edge < 80; ++edge) {
    top.clk_i = !top.clk_i;
    top.eval();
    context.timeInc(1);
  }
  top.rst_ni = 1;

  // CLOCK LOOP
  // Inputs change after the falling edge, as the cocotb benches drive them, so that the checkers
  // sample them one full cycle before the edge that uses them.
  unsigned noise = 12345u;
  const std::clock_t start = std::clock();
  for (long cycle = 0; cycle < cycles; ++cycle) {
    top.clk_i = 1;
    top.eval();
    context.timeInc(1);
    noise = noise * 1103515245u + 12345u;
    top.s_axis_sample_tvalid = samples;
    top.s_axis_sample_tdata = ((noise >> 4) & 0x3FFu) | (((noise >> 16) & 0x3FFu) << 16);
    top.time_tick_i = samples ? (cycle % 400 == 399) : 1;
    top.clk_i = 0;
    top.eval();
    context.timeInc(1);
  }
  const double seconds = double(std::clock() - start) / CLOCKS_PER_SEC;
  std::printf("model_loop: %ld cycles, samples %d, %.3f CPU s, %.0f cycles per CPU second\n", cycles,
              int(samples), seconds, cycles / seconds);
  top.final();
  return 0;
}

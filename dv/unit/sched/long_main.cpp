// Scheduler pause driver

#include <cstdint>
#include <cstdio>

#include "Vaq_sched.h"
#include "verilated.h"

namespace {

constexpr int kOpWidth = 121;  // chan_op_t in the large build
constexpr int kOpDataLsb = 20;
constexpr uint32_t kRowPrea = 2;

// Set one field of a packed operation
void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1U << (bit % 32);
    if ((value >> i) & 1ULL) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

void make_op(Vaq_sched* dut, uint32_t kind, uint64_t data) {
  uint32_t words[4] = {0, 0, 0, 0};
  set_bits(words, kOpWidth - 2, 2, kind);
  set_bits(words, kOpDataLsb, 32, data);
  for (int i = 0; i < 4; i++) dut->i_op[i] = words[i];
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Vaq_sched* dut = new Vaq_sched;

  // The pause length can be shortened with +log2=N to time the run
  int log2_cycles = 32;
  const char* arg = Verilated::commandArgsPlusMatch("log2=");
  if (arg && arg[0]) std::sscanf(arg, "+log2=%d", &log2_cycles);
  const uint64_t kPauseCycles = 1ULL << log2_cycles;
  int errors = 0;

  // Zero configuration: short timings, refresh and classing off
  for (size_t i = 0; i < sizeof(dut->i_cfg) / sizeof(EData); i++) dut->i_cfg[i] = 0;
  dut->i_rd_room = 1;
  dut->i_drained = 1;
  dut->i_row_ready = 1;
  dut->i_col_ready = 1;

  auto step = [&]() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  };

  // Reset and start
  dut->rst_n = 0;
  for (int i = 0; i < 5; i++) step();
  dut->rst_n = 1;
  dut->i_start = 1;
  step();
  dut->i_start = 0;

  // Feed the pause and the end marker, then count the pause
  int fed = 0;
  bool prea_seen = false;
  bool started = false;
  uint64_t paused = 0;
  uint64_t cycle = 0;
  while (!dut->o_ended && cycle < kPauseCycles + 1000) {
    if (fed == 0) make_op(dut, 2, kPauseCycles - 1);
    if (fed == 1) make_op(dut, 3, 0);
    dut->i_op_valid = fed < 2;
    dut->clk = 0;
    dut->eval();

    if (dut->o_pausing) {
      if (!started && !prea_seen) {
        std::printf("  ERROR: pause without a PREA before it\n");
        errors++;
      }
      started = true;
      paused++;
      if (dut->o_row_valid || dut->o_col_valid) {
        std::printf("  ERROR: command during the pause at cycle %llu\n", (unsigned long long)cycle);
        errors++;
      }
      if ((paused & ((1ULL << 28) - 1)) == 0) {
        std::printf("run: %llu of %llu pause cycles\n", (unsigned long long)paused,
                    (unsigned long long)kPauseCycles);
        std::fflush(stdout);
      }
    }
    prea_seen = dut->o_row_valid && dut->i_row_ready && dut->o_row_cmd == kRowPrea;
    if (dut->i_op_valid && dut->o_op_ready) fed++;

    dut->clk = 1;
    dut->eval();
    cycle++;
  }

  if (paused != kPauseCycles) {
    std::printf("  ERROR: pause lasted %llu cycles, want %llu\n", (unsigned long long)paused,
                (unsigned long long)kPauseCycles);
    errors++;
  }
  if (!dut->o_ended) {
    std::printf("  ERROR: no end after the pause\n");
    errors++;
  }
  std::printf("%s pause through the scheduler (%llu cycles)\n", errors ? "FAIL" : "PASS",
              (unsigned long long)paused);
  std::printf("%d passed, %d failed\n", errors ? 0 : 1, errors ? 1 : 0);
  dut->final();
  delete dut;
  return errors ? 1 : 0;
}

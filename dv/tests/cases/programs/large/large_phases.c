/* Runs of 64 functions chosen at random, each run called in address order */

#include "bank.h"

static volatile uint64_t sink;

FUNCTIONS256(1)
FUNCTIONS256(2)
FUNCTIONS256(3)

#define PHASE(name, p)                                              \
    __attribute__((noinline)) static uint64_t name(uint64_t x)      \
    {                                                               \
        CALLS64(p)                                                  \
        return x;                                                   \
    }

PHASE(phase_0, 10) PHASE(phase_1, 11) PHASE(phase_2, 12) PHASE(phase_3, 13)
PHASE(phase_4, 20) PHASE(phase_5, 21) PHASE(phase_6, 22) PHASE(phase_7, 23)
PHASE(phase_8, 30) PHASE(phase_9, 31) PHASE(phase_10, 32) PHASE(phase_11, 33)

static uint64_t run(uint32_t seed, int count)
{
    uint64_t x = seed;
    lcg_seed(seed);
    for (int step = 0; step < count; step++) {
        switch (lcg_next() % 12) {
        case 0: x = phase_0(x); break;
        case 1: x = phase_1(x); break;
        case 2: x = phase_2(x); break;
        case 3: x = phase_3(x); break;
        case 4: x = phase_4(x); break;
        case 5: x = phase_5(x); break;
        case 6: x = phase_6(x); break;
        case 7: x = phase_7(x); break;
        case 8: x = phase_8(x); break;
        case 9: x = phase_9(x); break;
        case 10: x = phase_10(x); break;
        default: x = phase_11(x); break;
        }
    }
    return x;
}

int main(void)
{
    uint64_t first = run(7, 80);
    sink = first;
    return run(7, 80) != first;
}

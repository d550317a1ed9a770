/* Calls 768 distinct functions in address order, over and over */

#include "bank.h"

static volatile uint64_t sink;

FUNCTIONS256(1)
FUNCTIONS256(2)
FUNCTIONS256(3)

__attribute__((noinline)) static uint64_t walk(uint64_t x)
{
    CALLS64(10) CALLS64(11) CALLS64(12) CALLS64(13)
    CALLS64(20) CALLS64(21) CALLS64(22) CALLS64(23)
    CALLS64(30) CALLS64(31) CALLS64(32) CALLS64(33)
    return x;
}

int main(void)
{
    uint64_t first = walk(1);
    uint64_t x = first;
    for (int round = 0; round < 6; round++)
        x = walk(x);
    sink = x;
    return walk(1) != first;
}

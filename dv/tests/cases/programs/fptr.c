/* Function pointer called through a random choice among eight targets */

#include "common.h"

#define CALLS 10000

typedef uint64_t (*step_fn)(uint64_t value);

static uint64_t step0(uint64_t value)
{
    return value * 3 + 1;
}

static uint64_t step1(uint64_t value)
{
    return value * 5 + 7;
}

static uint64_t step2(uint64_t value)
{
    return value * 11 + 11;
}

static uint64_t step3(uint64_t value)
{
    return (value << 3) - value + 13;
}

static uint64_t step4(uint64_t value)
{
    return (value << 4) - value + 17;
}

static uint64_t step5(uint64_t value)
{
    return value * 9 - 19;
}

static uint64_t step6(uint64_t value)
{
    return (value << 3) + (value << 2) + 23;
}

static uint64_t step7(uint64_t value)
{
    return value + 0x1234;
}

static step_fn const steps[8] = {step0, step1, step2, step3, step4, step5, step6, step7};

static uint32_t xorshift_state;

static uint32_t xorshift(void)
{
    uint32_t x = xorshift_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    xorshift_state = x;
    return x;
}

/* Every step is value * multiplier + addend */
static const uint64_t multipliers[8] = {3, 5, 11, 7, 15, 9, 12, 1};
static const uint64_t addends[8] = {1, 7, 11, 13, 17, -19, 23, 0x1234};

int main(void)
{
    int failures = 0;

    /* Call a random step each time */
    xorshift_state = 2463534242u;
    uint64_t value = 1;
    uint32_t histogram[8] = {0};
    for (int call = 0; call < CALLS; call++) {
        uint32_t choice = xorshift() & 7;
        value = steps[choice](value);
        histogram[choice]++;
    }

    /* Repeat the walk with the coefficients */
    xorshift_state = 2463534242u;
    uint64_t direct = 1;
    for (int call = 0; call < CALLS; call++) {
        uint32_t choice = xorshift() & 7;
        direct = direct * multipliers[choice] + addends[choice];
    }
    failures += value != direct;

    /* Every target must have been called */
    for (int choice = 0; choice < 8; choice++)
        failures += histogram[choice] == 0;
    return failures;
}

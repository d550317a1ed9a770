/* Nested loops with fixed trip counts and branches inside them */

#include "common.h"

static volatile int sink;

static int nested(void)
{
    int total = 0;
    for (int i = 0; i < 7; i++)
        for (int j = 0; j < 5; j++)
            for (int k = 0; k < 3; k++) {
                if ((i + j) % 3 == 0)
                    total += k;
                else if (j == 4)
                    total -= i;
                else
                    total ^= k << 1;
            }
    return total;
}

static int triangle(int n)
{
    int total = 0;
    for (int i = 0; i < n; i++)
        for (int j = 0; j <= i; j++)
            total += (i & j) ? 1 : 2;
    return total;
}

/* The same sum with the loops exchanged */
static int triangle_by_columns(int n)
{
    int total = 0;
    for (int j = 0; j < n; j++)
        for (int i = j; i < n; i++)
            total += (i & j) ? 1 : 2;
    return total;
}

static int popcount(uint32_t x)
{
    int n = 0;
    while (x) {
        n += x & 1;
        x >>= 1;
    }
    return n;
}

static int patterns(void)
{
    int total = 0;
    for (int i = 0; i < 120; i++) {
        if (i % 4 == 1)
            total += 3;
        if (i % 6 < 2)
            total -= 1;
        for (int j = 0; j < 9; j++) {
            if (j == 2 || j == 7)
                total += j;
        }
        for (int j = 0; j < 12; j++)
            total += (j & 3) == 0;
    }
    return total;
}

int main(void)
{
    int failures = 0;
    int first = 0;
    for (int round = 0; round < 40; round++) {
        int value = nested();
        if (round == 0)
            first = value;
        failures += value != first;
    }
    failures += triangle(60) != triangle_by_columns(60);
    int bits = 0;
    lcg_seed(5);
    for (int i = 0; i < 600; i++)
        bits += popcount(lcg_next());
    failures += bits < 600 * 8 || bits > 600 * 16;
    sink = patterns() + bits;
    return failures;
}

/* Recursion deeper than the return stack: Fibonacci, Ackermann, flood fill, mutual recursion */

#include "common.h"

#define SIDE 28

static char grid[SIDE][SIDE];

static int fib(int n)
{
    if (n < 2)
        return n;
    return fib(n - 1) + fib(n - 2);
}

static int ackermann(int m, int n)
{
    if (m == 0)
        return n + 1;
    if (n == 0)
        return ackermann(m - 1, 1);
    return ackermann(m - 1, ackermann(m, n - 1));
}

static int flood(int row, int column)
{
    if (row < 0 || row >= SIDE || column < 0 || column >= SIDE)
        return 0;
    if (grid[row][column] != 0)
        return 0;
    grid[row][column] = 2;
    return 1 + flood(row + 1, column) + flood(row, column + 1) + flood(row - 1, column) + flood(row, column - 1);
}

static int is_odd(unsigned n);

static int is_even(unsigned n)
{
    return n == 0 ? 1 : is_odd(n - 1);
}

static int is_odd(unsigned n)
{
    return n == 0 ? 0 : is_even(n - 1);
}

/* Permutations of a small set, counted by recursion on the remaining items */
static int permute(int *items, int used, int count, int depth)
{
    if (depth == count)
        return items[0] < items[count - 1];
    int total = 0;
    for (int i = 0; i < count; i++) {
        if (used & (1 << i))
            continue;
        items[depth] = i;
        total += permute(items, used | (1 << i), count, depth + 1);
    }
    return total;
}

int main(void)
{
    int failures = 0;
    failures += fib(19) != 4181;
    failures += ackermann(2, 40) != 83;
    failures += ackermann(3, 3) != 61;

    /* Walls at random, then fill from the corner */
    lcg_seed(77);
    int open = 0;
    for (int row = 0; row < SIDE; row++)
        for (int column = 0; column < SIDE; column++) {
            grid[row][column] = (lcg_next() % 100) < 22 && (row | column);
            open += grid[row][column] == 0;
        }
    int filled = flood(0, 0);
    int marked = 0;
    for (int row = 0; row < SIDE; row++)
        for (int column = 0; column < SIDE; column++)
            marked += grid[row][column] == 2;
    failures += filled != marked || filled > open || filled < 1;

    int parity = 0;
    for (unsigned n = 0; n < 90; n++)
        parity += is_even(n) != ((n & 1) == 0);
    failures += parity;

    int items[6];
    failures += permute(items, 0, 6, 0) != 360;
    return failures;
}

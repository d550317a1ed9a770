/* Matrix kernels: multiply two ways, a clipped stencil and a banded solve */

#include "common.h"

#define N 20

static int a[N][N], b[N][N], bt[N][N], c1[N][N], c2[N][N];
static int image[N][N], smooth[N][N];

static void multiply(void)
{
    for (int i = 0; i < N; i++)
        for (int j = 0; j < N; j++) {
            int total = 0;
            for (int k = 0; k < N; k++)
                total += a[i][k] * b[k][j];
            c1[i][j] = total;
        }
}

static void multiply_transposed(void)
{
    for (int i = 0; i < N; i++)
        for (int j = 0; j < N; j++)
            bt[j][i] = b[i][j];
    for (int i = 0; i < N; i++)
        for (int j = 0; j < N; j++) {
            int total = 0;
            const int *row = a[i];
            const int *column = bt[j];
            for (int k = 0; k < N; k++)
                total += row[k] * column[k];
            c2[i][j] = total;
        }
}

/* Five-point stencil with edge clipping and a saturating result */
static void stencil(void)
{
    for (int i = 0; i < N; i++)
        for (int j = 0; j < N; j++) {
            int total = image[i][j] * 4;
            int weight = 4;
            if (i > 0) {
                total += image[i - 1][j];
                weight++;
            }
            if (i < N - 1) {
                total += image[i + 1][j];
                weight++;
            }
            if (j > 0) {
                total += image[i][j - 1];
                weight++;
            }
            if (j < N - 1) {
                total += image[i][j + 1];
                weight++;
            }
            int value = total / weight;
            smooth[i][j] = value > 200 ? 200 : value < 20 ? 20 : value;
        }
}

/* Tridiagonal elimination in fixed point */
static int solve(int size)
{
    static long lower[N], diag[N], upper[N], rhs[N], x[N];
    for (int i = 0; i < size; i++) {
        lower[i] = -1;
        diag[i] = 4 << 10;
        upper[i] = -1;
        rhs[i] = (long)(lcg_next() % 1000) << 10;
    }
    for (int i = 1; i < size; i++) {
        long factor = (lower[i] << 10) / diag[i - 1];
        diag[i] -= (factor * upper[i - 1]) >> 10;
        rhs[i] -= (factor * rhs[i - 1]) >> 10;
    }
    x[size - 1] = (rhs[size - 1] << 10) / diag[size - 1];
    for (int i = size - 2; i >= 0; i--)
        x[i] = ((rhs[i] - ((upper[i] * x[i + 1]) >> 10)) << 10) / diag[i];
    long total = 0;
    for (int i = 0; i < size; i++)
        total += x[i];
    return total > 0;
}

int main(void)
{
    int failures = 0;
    lcg_seed(99);
    for (int round = 0; round < 3; round++) {
        for (int i = 0; i < N; i++)
            for (int j = 0; j < N; j++) {
                a[i][j] = (int)(lcg_next() % 17) - 8;
                b[i][j] = (int)(lcg_next() % 13) - 6;
                image[i][j] = (int)(lcg_next() % 256);
            }
        multiply();
        multiply_transposed();
        for (int i = 0; i < N; i++)
            for (int j = 0; j < N; j++)
                failures += c1[i][j] != c2[i][j];
        stencil();
        for (int i = 0; i < N; i++)
            for (int j = 0; j < N; j++)
                failures += smooth[i][j] < 20 || smooth[i][j] > 200;
        failures += !solve(N - round);
    }
    return failures;
}

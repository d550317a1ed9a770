/* A small stack-machine interpreter running a prime sieve by trial division and a Collatz walk */

#include "common.h"

enum op {
    OP_PUSH, OP_LOAD, OP_STORE, OP_ADD, OP_SUB, OP_MUL, OP_MOD, OP_DIV2,
    OP_LT, OP_EQ, OP_JMP, OP_JZ, OP_JNZ, OP_DUP, OP_DROP, OP_ODD, OP_HALT
};

struct insn {
    unsigned char op;
    int arg;
};

static int run(const struct insn *code, int *vars)
{
    int stack[32];
    int sp = 0;
    int pc = 0;
    for (;;) {
        const struct insn *in = &code[pc++];
        switch (in->op) {
        case OP_PUSH: stack[sp++] = in->arg; break;
        case OP_LOAD: stack[sp++] = vars[in->arg]; break;
        case OP_STORE: vars[in->arg] = stack[--sp]; break;
        case OP_ADD: sp--; stack[sp - 1] += stack[sp]; break;
        case OP_SUB: sp--; stack[sp - 1] -= stack[sp]; break;
        case OP_MUL: sp--; stack[sp - 1] *= stack[sp]; break;
        case OP_MOD: sp--; stack[sp - 1] %= stack[sp]; break;
        case OP_DIV2: stack[sp - 1] >>= 1; break;
        case OP_LT: sp--; stack[sp - 1] = stack[sp - 1] < stack[sp]; break;
        case OP_EQ: sp--; stack[sp - 1] = stack[sp - 1] == stack[sp]; break;
        case OP_JMP: pc = in->arg; break;
        case OP_JZ: if (stack[--sp] == 0) pc = in->arg; break;
        case OP_JNZ: if (stack[--sp] != 0) pc = in->arg; break;
        case OP_DUP: stack[sp] = stack[sp - 1]; sp++; break;
        case OP_DROP: sp--; break;
        case OP_ODD: stack[sp - 1] &= 1; break;
        case OP_HALT: return sp;
        default: return -1;
        }
    }
}

/* Trial division, vars: 0 n, 1 d, 2 count, 3 limit, 4 prime flag */
static const struct insn primes[] = {
    /* 0 */ {OP_PUSH, 2}, {OP_STORE, 0}, {OP_PUSH, 0}, {OP_STORE, 2},
    /* 4 outer: stop when n reaches the limit */
    {OP_LOAD, 0}, {OP_LOAD, 3}, {OP_LT, 0}, {OP_JZ, 40},
    /* 8 */ {OP_PUSH, 2}, {OP_STORE, 1}, {OP_PUSH, 1}, {OP_STORE, 4},
    /* 12 inner: while d * d < n + 1 */
    {OP_LOAD, 1}, {OP_LOAD, 1}, {OP_MUL, 0}, {OP_LOAD, 0}, {OP_PUSH, 1}, {OP_ADD, 0}, {OP_LT, 0}, {OP_JZ, 31},
    /* 20 a zero remainder is a divisor */
    {OP_LOAD, 0}, {OP_LOAD, 1}, {OP_MOD, 0}, {OP_JZ, 29},
    /* 24 */ {OP_LOAD, 1}, {OP_PUSH, 1}, {OP_ADD, 0}, {OP_STORE, 1}, {OP_JMP, 12},
    /* 29 composite */ {OP_PUSH, 0}, {OP_STORE, 4},
    /* 31 done */ {OP_LOAD, 2}, {OP_LOAD, 4}, {OP_ADD, 0}, {OP_STORE, 2},
    /* 35 */ {OP_LOAD, 0}, {OP_PUSH, 1}, {OP_ADD, 0}, {OP_STORE, 0}, {OP_JMP, 4},
    /* 40 */ {OP_HALT, 0},
};

/* Collatz walk, vars: 0 x, 1 steps */
static const struct insn collatz[] = {
    /* 0 */ {OP_LOAD, 0}, {OP_PUSH, 1}, {OP_EQ, 0}, {OP_JNZ, 21},
    /* 4 */ {OP_LOAD, 0}, {OP_ODD, 0}, {OP_JZ, 13},
    /* 7 odd */ {OP_LOAD, 0}, {OP_PUSH, 3}, {OP_MUL, 0}, {OP_PUSH, 1}, {OP_ADD, 0}, {OP_JMP, 15},
    /* 13 even */ {OP_LOAD, 0}, {OP_DIV2, 0},
    /* 15 */ {OP_STORE, 0}, {OP_LOAD, 1}, {OP_PUSH, 1}, {OP_ADD, 0}, {OP_STORE, 1}, {OP_JMP, 0},
    /* 21 */ {OP_HALT, 0},
};

static int collatz_direct(int x)
{
    int steps = 0;
    while (x != 1) {
        x = (x & 1) ? 3 * x + 1 : x >> 1;
        steps++;
    }
    return steps;
}

int main(void)
{
    int failures = 0;

    int vars[8] = {0};
    vars[3] = 400;
    run(primes, vars);
    int direct = 0;
    for (int n = 2; n < 400; n++) {
        int prime = 1;
        for (int d = 2; d * d < n + 1; d++)
            if (n % d == 0) {
                prime = 0;
                break;
            }
        direct += prime;
    }
    failures += vars[2] != direct || direct != 78;

    for (int start = 3; start < 60; start += 2) {
        int state[4] = {start, 0, 0, 0};
        run(collatz, state);
        failures += state[1] != collatz_direct(start);
    }
    return failures;
}

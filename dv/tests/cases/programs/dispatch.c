/* Threaded bytecode interpreter with one shared dispatch jump */

#include "common.h"

enum op {
    OP_PUSH, OP_LOAD, OP_STORE, OP_ADD, OP_SUB, OP_MUL, OP_LESS, OP_JUMP, OP_JUMP_NZ, OP_DUP, OP_HALT, OP_COUNT
};

struct insn {
    unsigned char op;
    short arg;
};

static unsigned long executed[OP_COUNT];

/* Every handler goes back to the one dispatch point. The count at dispatch keeps that block
 * longer than gcc copies into each handler, so a single jr dispatches every step. */
static long run(const struct insn *code, long *vars)
{
    static const void *const handlers[OP_COUNT] = {
        &&push, &&load, &&store, &&add, &&sub, &&mul, &&less, &&jump, &&jump_nz, &&dup, &&halt,
    };
    long stack[16];
    int sp = 0;
    const struct insn *next = code;
    const struct insn *in;

dispatch:
    in = next++;
    executed[in->op]++;
    goto *handlers[in->op];

push:
    stack[sp++] = in->arg;
    goto dispatch;
load:
    stack[sp++] = vars[in->arg];
    goto dispatch;
store:
    vars[in->arg] = stack[--sp];
    goto dispatch;
add:
    sp--;
    stack[sp - 1] += stack[sp];
    goto dispatch;
sub:
    sp--;
    stack[sp - 1] -= stack[sp];
    goto dispatch;
mul:
    sp--;
    stack[sp - 1] *= stack[sp];
    goto dispatch;
less:
    sp--;
    stack[sp - 1] = stack[sp - 1] < stack[sp];
    goto dispatch;
jump:
    next = code + in->arg;
    goto dispatch;
jump_nz:
    if (stack[--sp] != 0)
        next = code + in->arg;
    goto dispatch;
dup:
    stack[sp] = stack[sp - 1];
    sp++;
    goto dispatch;
halt:
    return sp;
}

/* Sum of squares below n, vars: 0 i, 1 n, 2 sum */
static const struct insn squares[] = {
    /* 0 */ {OP_PUSH, 0}, {OP_STORE, 0}, {OP_PUSH, 0}, {OP_STORE, 2},
    /* 4 loop */ {OP_LOAD, 0}, {OP_DUP, 0}, {OP_MUL, 0}, {OP_LOAD, 2}, {OP_ADD, 0}, {OP_STORE, 2},
    /* 10 */ {OP_LOAD, 0}, {OP_PUSH, 1}, {OP_ADD, 0}, {OP_DUP, 0}, {OP_STORE, 0},
    /* 15 */ {OP_LOAD, 1}, {OP_LESS, 0}, {OP_JUMP_NZ, 4},
    /* 18 */ {OP_HALT, 0},
};

/* Greatest common divisor by subtraction, vars: 0 a, 1 b */
static const struct insn gcd[] = {
    /* 0 stop when a equals b */ {OP_LOAD, 0}, {OP_LOAD, 1}, {OP_SUB, 0}, {OP_JUMP_NZ, 5}, {OP_HALT, 0},
    /* 5 */ {OP_LOAD, 0}, {OP_LOAD, 1}, {OP_LESS, 0}, {OP_JUMP_NZ, 14},
    /* 9 a minus b */ {OP_LOAD, 0}, {OP_LOAD, 1}, {OP_SUB, 0}, {OP_STORE, 0}, {OP_JUMP, 0},
    /* 14 b minus a */ {OP_LOAD, 1}, {OP_LOAD, 0}, {OP_SUB, 0}, {OP_STORE, 1}, {OP_JUMP, 0},
};

static long gcd_direct(long a, long b)
{
    while (b) {
        long rest = a % b;
        a = b;
        b = rest;
    }
    return a;
}

int main(void)
{
    int failures = 0;
    lcg_seed(2024);
    for (int round = 0; round < 8; round++) {
        /* Sum the squares below n */
        long n = 60 + 20 * round;
        long squares_vars[4] = {0, n, 0, 0};
        failures += run(squares, squares_vars) != 0;
        failures += squares_vars[2] != (n - 1) * n * (2 * n - 1) / 6;

        /* Take the gcd of random pairs */
        for (int pair = 0; pair < 8; pair++) {
            long a = 1 + lcg_next() % 200;
            long b = 1 + lcg_next() % 200;
            long gcd_vars[4] = {a, b, 0, 0};
            failures += run(gcd, gcd_vars) != 0;
            failures += gcd_vars[0] != gcd_direct(a, b);
        }
    }

    /* Check that every step went through dispatch */
    failures += executed[OP_HALT] != 8 * 9;
    failures += executed[OP_JUMP_NZ] == 0 || executed[OP_JUMP] == 0;
    return failures;
}

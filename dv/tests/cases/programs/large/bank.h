/* Bank of distinct functions, several times the size of the instruction cache */

#ifndef BANK_H
#define BANK_H

#include "../common.h"

/*
 * Each function is straight-line arithmetic with one branch, about 250 bytes
 * of code. The constants depend on the function's number, so the compiler
 * can neither merge nor fold the functions. Numbers are written with the
 * digits 0 to 3 after a leading 1 to 3, so that no pasted number reads as
 * an octal literal.
 */
#define STEP(id, k)                                                 \
    x = x * (0x9E3779B1u + (id) * 2654435761u + (k)) +              \
        ((uint64_t)(id) * 0x45D9F3Bu ^ (k));                        \
    x ^= x >> (((id) + (k)) % 13 + 3);

#define BODY(id)                                                    \
    STEP(id, 1) STEP(id, 2) STEP(id, 3) STEP(id, 4)                 \
    if (x & (1ul << ((id) % 11))) {                                 \
        STEP(id, 5) STEP(id, 6)                                     \
    } else {                                                        \
        STEP(id, 7)                                                 \
    }                                                               \
    STEP(id, 8) STEP(id, 9)

#define FUNCTION(id)                                                \
    __attribute__((noinline, noclone)) uint64_t bank_##id(uint64_t x) \
    {                                                               \
        BODY(id)                                                    \
        return x;                                                   \
    }

#define FUNCTIONS4(p) FUNCTION(p##0) FUNCTION(p##1) FUNCTION(p##2) FUNCTION(p##3)
#define FUNCTIONS16(p) FUNCTIONS4(p##0) FUNCTIONS4(p##1) FUNCTIONS4(p##2) FUNCTIONS4(p##3)
#define FUNCTIONS64(p) FUNCTIONS16(p##0) FUNCTIONS16(p##1) FUNCTIONS16(p##2) FUNCTIONS16(p##3)
#define FUNCTIONS256(p) FUNCTIONS64(p##0) FUNCTIONS64(p##1) FUNCTIONS64(p##2) FUNCTIONS64(p##3)

/* Direct calls of a run of functions in address order */
#define CALL(id) x = bank_##id(x);
#define CALLS4(p) CALL(p##0) CALL(p##1) CALL(p##2) CALL(p##3)
#define CALLS16(p) CALLS4(p##0) CALLS4(p##1) CALLS4(p##2) CALLS4(p##3)
#define CALLS64(p) CALLS16(p##0) CALLS16(p##1) CALLS16(p##2) CALLS16(p##3)

#endif

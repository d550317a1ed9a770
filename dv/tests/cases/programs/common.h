/* Helpers shared by the accuracy programs */

#ifndef COMMON_H
#define COMMON_H

typedef unsigned long size_t;
typedef unsigned long uint64_t;
typedef unsigned int uint32_t;

void *memset(void *dest, int value, size_t count);
void *memcpy(void *dest, const void *src, size_t count);

/* Linear congruential generator with a fixed seed, so every run is the same */
static uint32_t lcg_state = 12345u;

static inline uint32_t lcg_next(void)
{
    lcg_state = lcg_state * 1103515245u + 12345u;
    return lcg_state >> 8;
}

static inline void lcg_seed(uint32_t seed)
{
    lcg_state = seed;
}

#endif

/* Memory helpers that the compiler may call */

#include "common.h"

void *memset(void *dest, int value, size_t count)
{
    unsigned char *bytes = dest;
    while (count--)
        *bytes++ = (unsigned char)value;
    return dest;
}

void *memcpy(void *dest, const void *src, size_t count)
{
    unsigned char *to = dest;
    const unsigned char *from = src;
    while (count--)
        *to++ = *from++;
    return dest;
}

#include "rt.h"

static uint64_t rand_state = 0x9e3779b97f4a7c15ull;

// SYSTEM CALLS
static long sys_write(int fd, const void *buf, size_t n)
{
    register long a0 __asm__("a0") = fd;
    register long a1 __asm__("a1") = (long)buf;
    register long a2 __asm__("a2") = (long)n;
    register long a7 __asm__("a7") = 64;
    __asm__ volatile("ecall" : "+r"(a0) : "r"(a1), "r"(a2), "r"(a7) : "memory");
    return a0;
}

// MEMORY AND STRINGS
void *memcpy(void *dst, const void *src, size_t n)
{
    unsigned char *d = dst;
    const unsigned char *s = src;
    while (n--)
        *d++ = *s++;
    return dst;
}

void *memset(void *dst, int value, size_t n)
{
    unsigned char *d = dst;
    while (n--)
        *d++ = (unsigned char)value;
    return dst;
}

int memcmp(const void *a, const void *b, size_t n)
{
    const unsigned char *p = a, *q = b;
    for (; n; n--, p++, q++)
        if (*p != *q)
            return *p - *q;
    return 0;
}

size_t strlen(const char *s)
{
    const char *p = s;
    while (*p)
        p++;
    return p - s;
}

int strcmp(const char *a, const char *b)
{
    while (*a && *a == *b) {
        a++;
        b++;
    }
    return (unsigned char)*a - (unsigned char)*b;
}

// OUTPUT
void put_str(const char *s)
{
    sys_write(1, s, strlen(s));
}

void put_num(const char *label, uint64_t value)
{
    char text[24];
    int pos = sizeof text;

    text[--pos] = 0;
    text[--pos] = '\n';
    do {
        text[--pos] = '0' + value % 10;
        value /= 10;
    } while (value);
    put_str(label);
    put_str(" ");
    put_str(text + pos);
}

// XORSHIFT64
void rand_seed(uint64_t seed)
{
    rand_state = seed ? seed : 1;
}

uint64_t rand_next(void)
{
    uint64_t x = rand_state;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    rand_state = x;
    return x;
}

#ifndef RT_H
#define RT_H

#include <stddef.h>
#include <stdint.h>

void *memcpy(void *dst, const void *src, size_t n);
void *memset(void *dst, int value, size_t n);
int memcmp(const void *a, const void *b, size_t n);
size_t strlen(const char *s);
int strcmp(const char *a, const char *b);

void put_str(const char *s);
void put_num(const char *label, uint64_t value);

uint64_t rand_next(void);
void rand_seed(uint64_t seed);

#endif

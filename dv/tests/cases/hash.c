#include "rt.h"

#define BUCKETS 1024
#define KEYS    1000
#define KEY_LEN 16

struct entry {
    char key[KEY_LEN];
    uint32_t value;
    int next;
};

static struct entry pool[KEYS];
static int buckets[BUCKETS];
static int pool_used;
static char names[KEYS][KEY_LEN];

static uint32_t fnv1a(const char *s)
{
    uint32_t h = 2166136261u;
    while (*s) {
        h ^= (unsigned char)*s++;
        h *= 16777619u;
    }
    return h;
}

static void make_key(char *out, uint64_t seed)
{
    static const char letters[] = "abcdefghijklmnopqrstuvwxyz0123456789";
    int len = 4 + seed % 9;
    seed /= 9;
    for (int i = 0; i < len; i++) {
        out[i] = letters[seed % 36];
        seed /= 36;
        if (seed == 0)
            seed = 0x5bd1e995u + i;
    }
    out[len] = 0;
}

static struct entry *lookup(const char *key)
{
    for (int e = buckets[fnv1a(key) % BUCKETS]; e >= 0; e = pool[e].next)
        if (strcmp(pool[e].key, key) == 0)
            return &pool[e];
    return 0;
}

static void insert(const char *key, uint32_t value)
{
    struct entry *found = lookup(key);
    if (found) {
        found->value += value;
        return;
    }
    uint32_t b = fnv1a(key) % BUCKETS;
    struct entry *e = &pool[pool_used];
    memcpy(e->key, key, strlen(key) + 1);
    e->value = value;
    e->next = buckets[b];
    buckets[b] = pool_used++;
}

static int remove_key(const char *key)
{
    uint32_t b = fnv1a(key) % BUCKETS;
    for (int *link = &buckets[b]; *link >= 0; link = &pool[*link].next) {
        if (strcmp(pool[*link].key, key) == 0) {
            *link = pool[*link].next;
            return 1;
        }
    }
    return 0;
}

int main(void)
{
    uint64_t sum = 0;
    int hits = 0, removed = 0;

    for (int b = 0; b < BUCKETS; b++)
        buckets[b] = -1;

    rand_seed(777);
    for (int i = 0; i < KEYS; i++)
        make_key(names[i], rand_next());

    // INSERT WITH REPEATS
    for (int i = 0; i < KEYS; i++) {
        insert(names[i], i);
        if ((rand_next() & 3) == 0)
            insert(names[rand_next() % (i + 1)], 1);
    }

    // MIXED LOOKUPS
    for (int i = 0; i < 2 * KEYS; i++) {
        char probe[KEY_LEN];
        if (rand_next() & 1)
            memcpy(probe, names[rand_next() % KEYS], KEY_LEN);
        else
            make_key(probe, rand_next());
        struct entry *e = lookup(probe);
        if (e) {
            hits++;
            sum += e->value;
        }
    }

    // REMOVE A THIRD
    for (int i = 0; i < KEYS; i += 3)
        removed += remove_key(names[i]);
    for (int i = 0; i < KEYS; i++)
        if (lookup(names[i]))
            sum += i;

    put_num("hash hits", hits);
    put_num("hash removed", removed);
    put_num("hash checksum", sum);
    return 0;
}

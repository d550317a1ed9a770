/* String kernels: word counting in a hash table, KMP against naive search, word sort */

#include "common.h"

#define TEXT_SIZE 3000
#define BUCKETS 64
#define MAX_WORDS 400

static char text[TEXT_SIZE + 1];
static const char *syllables[] = {"ka", "to", "ri", "men", "sa", "lo", "vi", "ne", "du", "pa", "qua", "zen"};

struct word {
    const char *start;
    int length;
    int count;
    struct word *next;
};

static struct word words[MAX_WORDS];
static struct word *buckets[BUCKETS];
static int word_count;

static int string_length(const char *s)
{
    int n = 0;
    while (s[n])
        n++;
    return n;
}

static int same(const char *x, int x_length, const char *y, int y_length)
{
    if (x_length != y_length)
        return 0;
    for (int i = 0; i < x_length; i++)
        if (x[i] != y[i])
            return 0;
    return 1;
}

static int compare(const struct word *x, const struct word *y)
{
    int n = x->length < y->length ? x->length : y->length;
    for (int i = 0; i < n; i++) {
        if (x->start[i] != y->start[i])
            return x->start[i] < y->start[i] ? -1 : 1;
    }
    return x->length - y->length;
}

static unsigned hash(const char *s, int length)
{
    unsigned h = 2166136261u;
    for (int i = 0; i < length; i++)
        h = (h ^ (unsigned char)s[i]) * 16777619u;
    return h;
}

static void make_text(void)
{
    int n = 0;
    while (n < TEXT_SIZE - 16) {
        int parts = 1 + lcg_next() % 3;
        for (int p = 0; p < parts; p++) {
            const char *s = syllables[lcg_next() % 12];
            while (*s)
                text[n++] = *s++;
        }
        uint32_t gap = lcg_next() % 10;
        text[n++] = gap == 0 ? ',' : gap == 1 ? '.' : ' ';
        if (gap < 2)
            text[n++] = ' ';
    }
    text[n] = 0;
}

static int is_letter(char c)
{
    return (c >= 'a' && c <= 'z') || (c >= 'A' && c <= 'Z');
}

static void count_words(void)
{
    const char *p = text;
    while (*p) {
        while (*p && !is_letter(*p))
            p++;
        const char *start = p;
        while (is_letter(*p))
            p++;
        int length = (int)(p - start);
        if (length == 0)
            break;
        unsigned bucket = hash(start, length) % BUCKETS;
        struct word *w = buckets[bucket];
        while (w && !same(w->start, w->length, start, length))
            w = w->next;
        if (w) {
            w->count++;
        } else if (word_count < MAX_WORDS) {
            w = &words[word_count++];
            w->start = start;
            w->length = length;
            w->count = 1;
            w->next = buckets[bucket];
            buckets[bucket] = w;
        }
    }
}

static int naive_search(const char *hay, const char *needle)
{
    int hits = 0;
    int m = string_length(needle);
    for (int i = 0; hay[i]; i++) {
        int j = 0;
        while (j < m && hay[i + j] == needle[j])
            j++;
        hits += j == m;
    }
    return hits;
}

static int kmp_search(const char *hay, const char *needle)
{
    int failure[32];
    int m = string_length(needle);
    failure[0] = 0;
    for (int i = 1, k = 0; i < m; i++) {
        while (k > 0 && needle[i] != needle[k])
            k = failure[k - 1];
        if (needle[i] == needle[k])
            k++;
        failure[i] = k;
    }
    int hits = 0;
    for (int i = 0, k = 0; hay[i]; i++) {
        while (k > 0 && hay[i] != needle[k])
            k = failure[k - 1];
        if (hay[i] == needle[k])
            k++;
        if (k == m) {
            hits++;
            k = failure[k - 1];
        }
    }
    return hits;
}

int main(void)
{
    int failures = 0;
    lcg_seed(4242);
    make_text();
    count_words();

    int total = 0;
    for (int i = 0; i < word_count; i++)
        total += words[i].count;
    failures += total < 100 || word_count < 20;

    static const char *needles[] = {"kato", "men", "saqua", "rine", "zenzen", "a", "dupa lo"};
    for (unsigned i = 0; i < sizeof(needles) / sizeof(needles[0]); i++)
        failures += naive_search(text, needles[i]) != kmp_search(text, needles[i]);

    /* Insertion sort of the distinct words */
    static struct word *order[MAX_WORDS];
    for (int i = 0; i < word_count; i++) {
        struct word *w = &words[i];
        int j = i - 1;
        while (j >= 0 && compare(order[j], w) > 0) {
            order[j + 1] = order[j];
            j--;
        }
        order[j + 1] = w;
    }
    for (int i = 1; i < word_count; i++)
        failures += compare(order[i - 1], order[i]) >= 0;
    return failures;
}

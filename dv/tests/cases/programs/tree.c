/* Tree search: a binary search tree with inserts, lookups and deletes, and binary search */

#include "common.h"

#define NODES 1500
#define SORTED 1024

struct node {
    int key;
    struct node *left;
    struct node *right;
};

static struct node pool[NODES];
static int pool_used;
static int sorted_keys[SORTED];

static struct node *insert(struct node *root, int key, int *added)
{
    struct node **link = &root;
    while (*link) {
        if (key < (*link)->key)
            link = &(*link)->left;
        else if (key > (*link)->key)
            link = &(*link)->right;
        else
            return root;
    }
    struct node *n = &pool[pool_used++];
    n->key = key;
    n->left = n->right = 0;
    *link = n;
    (*added)++;
    return root;
}

static int find(const struct node *root, int key)
{
    while (root) {
        if (key == root->key)
            return 1;
        root = key < root->key ? root->left : root->right;
    }
    return 0;
}

static struct node *remove_key(struct node *root, int key, int *removed)
{
    if (!root)
        return 0;
    if (key < root->key) {
        root->left = remove_key(root->left, key, removed);
    } else if (key > root->key) {
        root->right = remove_key(root->right, key, removed);
    } else {
        (*removed)++;
        if (!root->left)
            return root->right;
        if (!root->right)
            return root->left;
        struct node *next = root->right;
        while (next->left)
            next = next->left;
        root->key = next->key;
        int ignored = 0;
        root->right = remove_key(root->right, next->key, &ignored);
    }
    return root;
}

static int count_in_order(const struct node *root, int *last, int *ordered)
{
    if (!root)
        return 0;
    int n = count_in_order(root->left, last, ordered);
    if (root->key <= *last)
        *ordered = 0;
    *last = root->key;
    return n + 1 + count_in_order(root->right, last, ordered);
}

static int binary_search(int key)
{
    int low = 0, high = SORTED - 1;
    while (low <= high) {
        int middle = (low + high) >> 1;
        if (sorted_keys[middle] == key)
            return middle;
        if (sorted_keys[middle] < key)
            low = middle + 1;
        else
            high = middle - 1;
    }
    return -1;
}

int main(void)
{
    int failures = 0;
    struct node *root = 0;
    int added = 0;
    lcg_seed(31337);
    for (int i = 0; i < NODES; i++)
        root = insert(root, (int)(lcg_next() % 5000), &added);

    int hits = 0;
    for (int key = 0; key < 5000; key += 3)
        hits += find(root, key);
    failures += hits == 0;

    int removed = 0;
    for (int key = 0; key < 5000; key += 7)
        root = remove_key(root, key, &removed);
    int last = -1, ordered = 1;
    failures += count_in_order(root, &last, &ordered) != added - removed || !ordered;

    for (int i = 0; i < SORTED; i++)
        sorted_keys[i] = 3 * i + 1;
    int found = 0;
    for (int key = 0; key < 3 * SORTED; key += 2)
        found += binary_search(key) >= 0;
    failures += found != SORTED / 2;
    return failures;
}

// ---------------------------------------------------------------------------
// sk_vpi_flip.c : register list and bit flips through VPI
// ---------------------------------------------------------------------------
#include <stdlib.h>
#include <string.h>

#include "vpi_user.h"

#ifdef __cplusplus
#define SK_DPI extern "C"
#else
#define SK_DPI
#endif

// ---------------------------------------------------------------------------
// Register table
// ---------------------------------------------------------------------------
static vpiHandle *flip_regs;
static int        flip_count;
static int        flip_room;

static void flip_add(vpiHandle reg) {
  if (flip_count == flip_room) {
    flip_room = flip_room ? 2 * flip_room : 4096;
    flip_regs = (vpiHandle *)realloc(flip_regs, (size_t)flip_room * sizeof(vpiHandle));
  }
  flip_regs[flip_count++] = reg;
}

static int name_ends_with(const char *name, const char *suffix) {
  size_t name_len   = strlen(name);
  size_t suffix_len = strlen(suffix);
  return name_len >= suffix_len && strcmp(name + name_len - suffix_len, suffix) == 0;
}

// An unpacked array adds one entry per element. Its bounds are not asked
// for, because the declared ranges here start at 0 or 1 and an index out of
// range only returns no handle.
static void add_array(vpiHandle array) {
  int size = vpi_get(vpiSize, array);
  for (int index = 0; index <= size; index++) {
    vpiHandle element = vpi_handle_by_index(array, index);
    if (element) flip_add(element);
  }
}

// Walks instances and generate scopes. This simulator lists generate scopes
// only as internal scopes and names an instance under one of them both as a
// module and as an internal scope, so children are taken once by name.
static void walk_scope(vpiHandle scope, const char *suffix) {
  static const int var_kinds[]   = {vpiReg, vpiRegArray};
  static const int scope_kinds[] = {vpiInternalScope, vpiModule};
  vpiHandle       *children = NULL;
  char           **names = NULL;
  int              count = 0;

  for (int k = 0; k < 2; k++) {
    vpiHandle iter = vpi_iterate(var_kinds[k], scope);
    vpiHandle var;
    if (!iter) continue;
    while ((var = vpi_scan(iter))) {
      if (!name_ends_with(vpi_get_str(vpiName, var), suffix)) continue;
      if (vpi_get(vpiType, var) == vpiRegArray) add_array(var);
      else flip_add(var);
    }
  }

  for (int k = 0; k < 2; k++) {
    vpiHandle iter = vpi_iterate(scope_kinds[k], scope);
    vpiHandle child;
    if (!iter) continue;
    while ((child = vpi_scan(iter))) {
      const char *name = vpi_get_str(vpiFullName, child);
      int         seen = 0;
      for (int i = 0; i < count && !seen; i++) seen = strcmp(names[i], name) == 0;
      if (seen) continue;
      children = (vpiHandle *)realloc(children, (size_t)(count + 1) * sizeof(vpiHandle));
      names = (char **)realloc(names, (size_t)(count + 1) * sizeof(char *));
      children[count] = child;
      names[count] = strdup(name);
      count++;
    }
  }

  for (int i = 0; i < count; i++) {
    walk_scope(children[i], suffix);
    free(names[i]);
  }
  free(children);
  free(names);
}

// ---------------------------------------------------------------------------
// DPI functions
// ---------------------------------------------------------------------------
// Appends every register under scope whose name ends in suffix; returns the
// index of the first one added, or -1 when the scope is not found
SK_DPI int sk_flip_scan(const char *scope, const char *suffix) {
  vpiHandle top = vpi_handle_by_name((PLI_BYTE8 *)scope, NULL);
  int       first = flip_count;
  if (!top) return -1;
  walk_scope(top, suffix);
  return first;
}

SK_DPI int sk_flip_count(void) { return flip_count; }

SK_DPI const char *sk_flip_name(int index) {
  if (index < 0 || index >= flip_count) return "";
  return vpi_get_str(vpiFullName, flip_regs[index]);
}

SK_DPI int sk_flip_width(int index) {
  if (index < 0 || index >= flip_count) return 0;
  return vpi_get(vpiSize, flip_regs[index]);
}

// Inverts one bit in place; returns its old value, or -1 for a bad index
SK_DPI int sk_flip_bit(int index, int bit) {
  s_vpi_value value;
  int         word;
  int         old;

  if (index < 0 || index >= flip_count || bit < 0 || bit >= sk_flip_width(index)) return -1;
  value.format = vpiVectorVal;
  vpi_get_value(flip_regs[index], &value);
  word = bit / 32;
  old = (int)((value.value.vector[word].aval >> (bit % 32)) & 1u);
  value.value.vector[word].aval ^= 1u << (bit % 32);
  vpi_put_value(flip_regs[index], &value, NULL, vpiNoDelay);
  return old;
}

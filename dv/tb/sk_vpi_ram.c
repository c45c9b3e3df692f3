// ---------------------------------------------------------------------------
// sk_vpi_ram.c : RAM wrapper lookup, access watch and flips through VPI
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
// RAM table
// ---------------------------------------------------------------------------
typedef struct {
  vpiHandle mem;
  vpiHandle read_en;
  vpiHandle write_en;
  vpiHandle read_addr;
  vpiHandle write_addr;
  char     *path;
  int       width;
  int       depth;
} sk_ram_t;

static sk_ram_t *rams;
static int       ram_count;

static vpiHandle port(const char *path, const char *name) {
  char     *full = (char *)malloc(strlen(path) + strlen(name) + 2);
  vpiHandle handle;
  strcpy(full, path);
  strcat(full, ".");
  strcat(full, name);
  handle = vpi_handle_by_name((PLI_BYTE8 *)full, NULL);
  free(full);
  return handle;
}

// One-port wrappers have en, we and addr; two-port ones ren, raddr, wen and
// waddr. A one-port RAM reads when en is set and we is clear.
static void ram_add(vpiHandle mem) {
  const char *full = vpi_get_str(vpiFullName, mem);
  size_t      length = strlen(full);
  sk_ram_t    ram;
  vpiHandle   first;

  if (length < 5 || strcmp(full + length - 4, ".mem") != 0) return;
  memset(&ram, 0, sizeof(ram));
  ram.mem = mem;
  ram.path = strdup(full);
  ram.path[length - 4] = '\0';
  ram.depth = vpi_get(vpiSize, mem);
  first = vpi_handle_by_index(mem, 0);
  ram.width = first ? vpi_get(vpiSize, first) : 0;
  ram.read_en = port(ram.path, "ren");
  if (ram.read_en) {
    ram.write_en = port(ram.path, "wen");
    ram.read_addr = port(ram.path, "raddr");
    ram.write_addr = port(ram.path, "waddr");
  } else {
    ram.read_en = port(ram.path, "en");
    ram.write_en = port(ram.path, "we");
    ram.read_addr = port(ram.path, "addr");
    ram.write_addr = ram.read_addr;
  }
  rams = (sk_ram_t *)realloc(rams, (size_t)(ram_count + 1) * sizeof(sk_ram_t));
  rams[ram_count++] = ram;
}

// Generate scopes appear both as internal scopes and as modules here, so
// children are taken once by name. This simulator iterates no vpiRegArray,
// so unpacked arrays are found among the vpiReg items by their type.
static void walk(vpiHandle scope) {
  static const int scope_kinds[] = {vpiInternalScope, vpiModule};
  vpiHandle       *children = NULL;
  char           **names = NULL;
  int              count = 0;
  vpiHandle        iter = vpi_iterate(vpiReg, scope);
  vpiHandle        item;

  if (iter) {
    while ((item = vpi_scan(iter))) {
      if (vpi_get(vpiType, item) == vpiRegArray && strcmp(vpi_get_str(vpiName, item), "mem") == 0)
        ram_add(item);
    }
  }

  for (int k = 0; k < 2; k++) {
    iter = vpi_iterate(scope_kinds[k], scope);
    if (!iter) continue;
    while ((item = vpi_scan(iter))) {
      const char *name = vpi_get_str(vpiFullName, item);
      int         seen = 0;
      for (int i = 0; i < count && !seen; i++) seen = strcmp(names[i], name) == 0;
      if (seen) continue;
      children = (vpiHandle *)realloc(children, (size_t)(count + 1) * sizeof(vpiHandle));
      names = (char **)realloc(names, (size_t)(count + 1) * sizeof(char *));
      children[count] = item;
      names[count] = strdup(name);
      count++;
    }
  }

  for (int i = 0; i < count; i++) {
    walk(children[i]);
    free(names[i]);
  }
  free(children);
  free(names);
}

static int value_of(vpiHandle signal) {
  s_vpi_value value;
  if (!signal) return -1;
  value.format = vpiIntVal;
  vpi_get_value(signal, &value);
  return value.value.integer;
}

// ---------------------------------------------------------------------------
// DPI functions
// ---------------------------------------------------------------------------
// Lists every RAM wrapper under scope once; returns how many, or -1 when the
// scope is not found
SK_DPI int sk_ram_scan(const char *scope) {
  vpiHandle top;
  if (ram_count > 0) return ram_count;
  top = vpi_handle_by_name((PLI_BYTE8 *)scope, NULL);
  if (!top) return -1;
  walk(top);
  return ram_count;
}

SK_DPI const char *sk_ram_path(int index) {
  return (index >= 0 && index < ram_count) ? rams[index].path : "";
}

SK_DPI int sk_ram_width(int index) {
  return (index >= 0 && index < ram_count) ? rams[index].width : 0;
}

SK_DPI int sk_ram_depth(int index) {
  return (index >= 0 && index < ram_count) ? rams[index].depth : 0;
}

// Request presented for the next rising edge; 0 when the ports are not
// visible
SK_DPI int sk_ram_access(int index, int *read, int *write, int *read_addr, int *write_addr) {
  sk_ram_t *ram;
  int       enable;
  int       write_enable;

  *read = 0;
  *write = 0;
  *read_addr = -1;
  *write_addr = -1;
  if (index < 0 || index >= ram_count) return 0;
  ram = &rams[index];
  if (!ram->read_en || !ram->write_en || !ram->read_addr || !ram->write_addr) return 0;
  enable = value_of(ram->read_en);
  write_enable = value_of(ram->write_en);
  if (ram->read_addr == ram->write_addr) {
    *read = enable == 1 && write_enable == 0;
    *write = enable == 1 && write_enable == 1;
  } else {
    *read = enable == 1;
    *write = write_enable == 1;
  }
  *read_addr = value_of(ram->read_addr);
  *write_addr = value_of(ram->write_addr);
  return 1;
}

// Inverts one bit of one word; returns its old value, or -1 for a bad index
SK_DPI int sk_ram_flip(int index, int addr, int bit) {
  s_vpi_value value;
  vpiHandle   word;
  int         old;

  if (index < 0 || index >= ram_count || bit < 0 || bit >= rams[index].width) return -1;
  word = vpi_handle_by_index(rams[index].mem, addr);
  if (!word) return -1;
  value.format = vpiVectorVal;
  vpi_get_value(word, &value);
  old = (int)((value.value.vector[bit / 32].aval >> (bit % 32)) & 1u);
  value.value.vector[bit / 32].aval ^= 1u << (bit % 32);
  vpi_put_value(word, &value, NULL, vpiNoDelay);
  return old;
}

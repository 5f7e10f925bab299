/* ==========================================================================
 * nk_elf.c : ELF64 program loader for the model
 * ========================================================================== */
#include <stdlib.h>
#include <string.h>

#include "nk_model.h"

#define EI_NIDENT 16
#define PT_LOAD   1
#define SHT_SYMTAB 2

typedef struct {
  uint8_t  ident[EI_NIDENT];
  uint16_t type;
  uint16_t machine;
  uint32_t version;
  uint64_t entry;
  uint64_t phoff;
  uint64_t shoff;
  uint32_t flags;
  uint16_t ehsize;
  uint16_t phentsize;
  uint16_t phnum;
  uint16_t shentsize;
  uint16_t shnum;
  uint16_t shstrndx;
} elf_header_t;

typedef struct {
  uint32_t type;
  uint32_t flags;
  uint64_t offset;
  uint64_t vaddr;
  uint64_t paddr;
  uint64_t filesz;
  uint64_t memsz;
  uint64_t align;
} elf_phdr_t;

typedef struct {
  uint32_t name;
  uint32_t type;
  uint64_t flags;
  uint64_t addr;
  uint64_t offset;
  uint64_t size;
  uint32_t link;
  uint32_t info;
  uint64_t addralign;
  uint64_t entsize;
} elf_shdr_t;

typedef struct {
  uint32_t name;
  uint8_t  info;
  uint8_t  other;
  uint16_t shndx;
  uint64_t value;
  uint64_t size;
} elf_sym_t;

static uint8_t *read_file(const char *path, long *size)
{
  FILE *f = fopen(path, "rb");
  if (!f)
    return NULL;
  fseek(f, 0, SEEK_END);
  *size = ftell(f);
  fseek(f, 0, SEEK_SET);
  uint8_t *buf = malloc((size_t)*size);
  if (buf && fread(buf, 1, (size_t)*size, f) != (size_t)*size) {
    free(buf);
    buf = NULL;
  }
  fclose(f);
  return buf;
}

static int check_header(const uint8_t *buf, long size)
{
  const elf_header_t *eh = (const elf_header_t *)buf;
  return size >= (long)sizeof *eh && memcmp(eh->ident, "\177ELF", 4) == 0 && eh->ident[4] == 2 &&
         eh->machine == 243;
}

int nk_elf_load(nk_model_t *m, const char *path, uint64_t *entry)
{
  long size;
  uint8_t *buf = read_file(path, &size);

  if (!buf || !check_header(buf, size)) {
    fprintf(stderr, "nk_model: %s is not a RISC-V ELF64 file\n", path);
    free(buf);
    return 1;
  }
  const elf_header_t *eh = (const elf_header_t *)buf;
  for (int i = 0; i < eh->phnum; i++) {
    const elf_phdr_t *ph = (const elf_phdr_t *)(buf + eh->phoff + (uint64_t)i * eh->phentsize);
    if (ph->type != PT_LOAD || ph->memsz == 0)
      continue;
    nk_mem_write_bytes(m, ph->paddr, buf + ph->offset, ph->filesz);
    for (uint64_t k = ph->filesz; k < ph->memsz; k++) {
      uint8_t zero = 0;
      nk_mem_write_bytes(m, ph->paddr + k, &zero, 1);
    }
  }
  *entry = eh->entry;
  free(buf);
  return 0;
}

static const elf_shdr_t *section(const uint8_t *buf, int index)
{
  const elf_header_t *eh = (const elf_header_t *)buf;
  return (const elf_shdr_t *)(buf + eh->shoff + (uint64_t)index * eh->shentsize);
}

int nk_elf_symbol(const char *path, const char *name, uint64_t *value)
{
  long size;
  uint8_t *buf = read_file(path, &size);
  int found = 0;

  if (!buf || !check_header(buf, size)) {
    free(buf);
    return 0;
  }
  const elf_header_t *eh = (const elf_header_t *)buf;
  for (int s = 0; s < eh->shnum && !found; s++) {
    const elf_shdr_t *sh = section(buf, s);
    if (sh->type != SHT_SYMTAB)
      continue;
    const char *strtab = (const char *)(buf + section(buf, (int)sh->link)->offset);
    uint64_t count = sh->size / sizeof(elf_sym_t);
    for (uint64_t k = 0; k < count; k++) {
      const elf_sym_t *sym = (const elf_sym_t *)(buf + sh->offset + k * sizeof(elf_sym_t));
      if (strcmp(strtab + sym->name, name) == 0) {
        *value = sym->value;
        found = 1;
        break;
      }
    }
  }
  free(buf);
  return found;
}

/* Applies the (offset, value) pairs of the .nk_config section through the
 * configuration port; returns the number of pairs, or -1 without a section. */
int nk_elf_config(nk_model_t *m, const char *path)
{
  long size;
  uint8_t *buf = read_file(path, &size);
  int pairs = -1;

  if (!buf || !check_header(buf, size)) {
    free(buf);
    return -1;
  }
  const elf_header_t *eh = (const elf_header_t *)buf;
  const char *names = (const char *)(buf + section(buf, eh->shstrndx)->offset);
  for (int s = 0; s < eh->shnum; s++) {
    const elf_shdr_t *sh = section(buf, s);
    if (strcmp(names + sh->name, ".nk_config") != 0)
      continue;
    const uint32_t *words = (const uint32_t *)(buf + sh->offset);
    pairs = (int)(sh->size / 8);
    for (int k = 0; k < pairs; k++)
      nk_cfg_write(m, words[2 * k], words[2 * k + 1]);
  }
  free(buf);
  return pairs;
}

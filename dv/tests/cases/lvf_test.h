// Test program helpers

#define FINISHER 0x100000
#define FINISH_PASS 0x5555
#define FINISH_FAIL 0x3333

#define MSTATUS_MPP 0x1800
#define MSTATUS_SPP 0x100

#define SATP_SV39 (8 << 60)
#define SATP_SV48 (9 << 60)
#define PTE_LEAF_KERNEL (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define PTE_LEAF_USER (PTE_LEAF_KERNEL | PTE_U)

// Page table entry bits
#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80

// PMP configuration
#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_TOR 0x08
#define PMP_NAPOT 0x18

#ifdef __ASSEMBLER__

// Write PTE value (ppn, flags) at table + 8 * index
.macro set_pte table, index, phys, flags, scratch1, scratch2
  la \scratch1, \table
  li \scratch2, ((\phys >> 12) << 10) | \flags
  sd \scratch2, (8 * \index)(\scratch1)
.endm

// Map table entry index to the page at label, with flags
.macro map_label table, index, label, flags, scratch1, scratch2
  la \scratch2, \label
  srli \scratch2, \scratch2, 12
  slli \scratch2, \scratch2, 10
  ori \scratch2, \scratch2, \flags
  la \scratch1, \table
  sd \scratch2, (8 * \index)(\scratch1)
.endm

// Point a table entry at a next-level table
.macro set_pte_table table, index, next, scratch1, scratch2
  map_label \table, \index, \next, PTE_V, \scratch1, \scratch2
.endm

// Turn on translation with root table, mode and ASID
.macro set_satp mode, root, asid, scratch1, scratch2
  la \scratch1, \root
  srli \scratch1, \scratch1, 12
  li \scratch2, (\mode | (\asid << 44))
  or \scratch1, \scratch1, \scratch2
  csrw satp, \scratch1
  sfence.vma
.endm

// Leave machine mode for privilege priv at label
.macro enter_mode priv, label, scratch
  li \scratch, MSTATUS_MPP
  csrc mstatus, \scratch
  li \scratch, (\priv << 11)
  csrs mstatus, \scratch
  la \scratch, \label
  csrw mepc, \scratch
  mret
.endm

// Open every address to every mode through PMP entry 15
.macro pmp_open_all scratch
  li \scratch, -1
  csrw pmpaddr15, \scratch
  li \scratch, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 56)
  csrs pmpcfg2, \scratch
.endm

#endif

#ifdef __ASSEMBLER__

// Trap handler for tests that provoke traps. It resumes at the address held
// in sscratch, in machine mode after an ecall and in the trapping mode
// otherwise, and counts traps in s11.
.macro resume_handler
  .align 2
  .globl trap_entry
trap_entry:
  addi s11, s11, 1
  csrr t0, mcause
  li t1, 8
  bltu t0, t1, 1f
  li t1, 12
  bgeu t0, t1, 1f
  li t1, MSTATUS_MPP
  csrs mstatus, t1
1:
  csrr t0, sscratch
  csrw mepc, t0
  mret
.endm

// A compressed addi inside code assembled with norvc
.macro c_addi reg, imm
  .option push
  .option rvc
  c.addi \reg, \imm
  .option pop
.endm

// Set where the next trap resumes
.macro resume_at label, scratch
  la \scratch, \label
  csrw sscratch, \scratch
.endm

// Fail unless the trap count in s11 equals count
.macro expect_traps count, scratch
  li \scratch, \count
  bne s11, \scratch, fail
.endm

// Copy the image at label to the block at a0, then fence.i
.macro load_image label
  la a1, \label
  call copy_image
  fence.i
.endm

// Emit the copy_image routine, which copies the 64-byte image at a1 to a0
.macro copy_image_routine
copy_image:
  .irp offset, 0, 8, 16, 24, 32, 40, 48, 56
  ld t0, \offset(a1)
  sd t0, \offset(a0)
  .endr
  ret
.endm

#endif

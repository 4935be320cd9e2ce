/* Control core: the parts of ctrl_csr_priv.S that QEMU can run as the control core's
 * specification requires (mconfigptr, user-mode counter reads with mcounteren = 0, TW = 1,
 * MPRV), for the comparison of the reference model with QEMU's commit stream. */
#define CSR_PRIV_QEMU
#include "ctrl_csr_priv.S"

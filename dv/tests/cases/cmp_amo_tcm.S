/* Compute hart: the A-extension checks of cmp_amo.S on the DTCM (outside the control
 * core's private window; the TCM subsystem's AMO unit and the load-store unit's
 * reservations). Not compared with QEMU (its spike machine has no memory there). */
#define AMO_BASE_TCM
#include "cmp_amo.S"

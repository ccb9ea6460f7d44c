`verilator_config
/* ==========================================================================
 * verilator.vlt : lint waivers, each with its reason
 * ========================================================================== */

/* The shared include files are read inside every module, and each module
 * uses only some of their constants */
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'PCPM_*'"

/* The last stage of each reset synchronizer is both the next stage's data
 * and the asynchronous reset of the logic it releases, as intended */
lint_off -rule SYNCASYNCNET -file "*rtl/pcpm_rst_sync.v"

/* The blanking flag of each sample goes to the capture memory, which is not
 * part of this build */
lint_off -rule UNUSEDSIGNAL -file "*rtl/pcpm_top.v" -match "*'in_blank'"

/* The capture words keep the 16 upper bits of Y_on, as the tap formats
 * specify */
lint_off -rule UNUSEDSIGNAL -file "*rtl/pcpm_cap.v" -match "*'ssp_yon_re'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pcpm_cap.v" -match "*'ssp_yon_im'*"

/* The capture macros are 39 bits wide and the spare 7 bits are written as
 * zero and never read */
lint_off -rule UNUSEDSIGNAL -file "*rtl/pcpm_cap.v" -match "*'ram_rdata_*'*"

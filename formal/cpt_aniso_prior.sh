#!/bin/sh
# writes cpt_aniso_prior.v, the cpt_aniso of the revision before cpt_aniso_delay.v was added, from
# the repository history. Without the history the miter has no reference and fails
set -eu
root=$(git -C "${CPT_ROOT:-.}" rev-parse --show-toplevel)
added=$(git -C "$root" log --diff-filter=A --format=%H -- rtl/cpt_aniso_delay.v | tail -n 1)
test -n "$added"
git -C "$root" show "$added^:rtl/cpt_aniso.v" > cpt_aniso_before.v
sed 's/^module cpt_aniso (/module cpt_aniso_prior (/' cpt_aniso_before.v > cpt_aniso_prior.v
grep -q '^module cpt_aniso_prior ($' cpt_aniso_prior.v

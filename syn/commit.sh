# Commit of a flow run

# Print the commit of the copy at root: its .commit file, written when it was
# exported with git archive, or the checkout's HEAD, marked when the named folders
# have uncommitted changes.
flow_commit() {
  local root=$1
  shift
  if [[ -s $root/.commit ]]; then
    cat "$root/.commit"
  elif [[ $(git -C "$root" rev-parse --show-toplevel 2> /dev/null) == "$root" ]]; then
    local commit
    commit=$(git -C "$root" rev-parse --short HEAD)
    git -C "$root" diff --quiet HEAD -- "$@" || commit="$commit+changes"
    echo "$commit"
  else
    return 1
  fi
}

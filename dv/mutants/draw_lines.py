"""Draw mutant rows on the lines of given commits

  draw_lines.py [--revision REV] [--dry-run] COUNT FILE[:COMMIT,COMMIT ...] ...

Appends COUNT rows, half of them in control logic, drawn with the runner's line filter, operators
and shuf source from the given files. A file with commits gives only the lines that `git blame`
puts on one of them, and a file without commits gives every line. Every other rule of
`mutate.py draw` holds. With --revision the files, their blame and the table are
read at that revision, and with --dry-run the picks are printed and the table is left as it is.
"""

import argparse
import subprocess

import mutate


def git(*arguments):
    """Return the output of a git command in the repository."""
    return subprocess.run(["git", "-C", str(mutate.ROOT), *arguments], capture_output=True,
                          text=True, check=True).stdout


def blamed_lines(relative, commits, revision):
    """Return the numbers of the lines of a file that one of the commits last changed."""
    numbers = set()
    commits = tuple(commits.split(","))
    for line in git("blame", "--porcelain", *revision, "--", relative).splitlines():
        words = line.split()
        if len(words) >= 3 and len(words[0]) == 40 and words[0].startswith(commits):
            numbers.add(int(words[2]))
    return numbers


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--revision")
    parser.add_argument("--dry-run", action="store_true")
    parser.add_argument("count", type=int)
    parser.add_argument("files", nargs="+", metavar="FILE[:COMMIT,...]")
    arguments = parser.parse_args()

    # Read the table and the files of the working tree or of the revision
    revision = [arguments.revision] if arguments.revision else []

    def read(relative):
        if revision:
            return git("show", f"{arguments.revision}:{relative}")
        return (mutate.ROOT / relative).read_text()

    rows = mutate.read_table()
    table = read(str(mutate.TABLE.relative_to(mutate.ROOT)))
    taken = {tuple(line.split("\t")[3:5]) for line in table.splitlines()[1:]}

    # Collect the candidate lines of every file
    found = {"control": [], "data": []}
    texts = {}
    for spec in arguments.files:
        relative, _, commits = spec.partition(":")
        texts[relative] = read(relative).splitlines()
        keep = blamed_lines(relative, commits, revision) if commits else None
        for kind, lines in mutate.candidates(relative, texts[relative], taken, keep).items():
            found[kind] += lines
            print(f"{relative}: {len(lines)} {kind} lines of {commits or 'every commit'}")
    print(f"candidates: {len(found['control'])} control, {len(found['data'])} data")

    # Draw and append
    picks = mutate.pick(found, arguments.count)
    if arguments.dry_run:
        for kind, place in picks:
            print(f"would draw ({kind}): {place}")
        return
    mutate.add_rows(rows, picks, texts)
    mutate.write_table(rows)


if __name__ == "__main__":
    main()

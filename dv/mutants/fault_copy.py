# Faulted copies of the tree

import pathlib
import shutil


def fresh_copy(root: pathlib.Path, tree: pathlib.Path, names: list[str]) -> None:
    # Copy the named folders and files into an emptied tree
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for name in names:
        source = root / name
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, tree / name)


def replace_line(lines: list[str], number: int, new: str) -> None:
    # Put the new text in place of one line, keeping its indent
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + new + "\n"

"""File list reader"""

import os


class FileListError(Exception):
    """A file list that names a missing file or an option not understood."""


def read(path, root=os.curdir):
    """Sources named by a .f file list, in order, following nested -f lists.

    Paths are taken relative to root, as the tools that read the lists take
    them relative to the folder they run in. Comments and + options are
    dropped, and any other option is an error.
    """
    if not os.path.isfile(os.path.join(root, path)):
        raise FileListError(f"file list {path} is missing")
    sources = []
    with open(os.path.join(root, path), encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.split("//", 1)[0].strip()
            if not text or text.startswith("+"):
                continue
            if text.startswith("-f "):
                sources.extend(read(text[3:].strip(), root))
            elif text.startswith("-"):
                raise FileListError(f"{path}:{number}: option not understood: {text!r}")
            else:
                source = os.path.normpath(text)
                if not os.path.isfile(os.path.join(root, source)):
                    raise FileListError(f"{path}:{number}: {text} is missing")
                sources.append(source)
    return sources
